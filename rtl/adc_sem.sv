// Ordered semaphore unit
//
// Requests and releases are registered and checked one cycle after their handshake against the
// thread state from the tracker. An accepted request joins its semaphore's waiter queue at once,
// or, if it is ordered and its thread lacks the turn, waits in the thread's slot and joins when
// the turn arrives. One grant decision per cycle serves the free semaphores round-robin together
// with the error grants, and thread ends, unlinks, parity resets and logs run beside it.
module adc_sem
  import adc_pkg::*;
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

  localparam int unsigned ERR_GRANTS = 4;
  localparam int unsigned OUT_GRANTS = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_GRANTS + 1);
  localparam int unsigned ERR_COUNT_W = $clog2(ERR_GRANTS + 1);
  localparam int unsigned AUTO_W = 8;
  localparam int unsigned SOURCES = 3;
  localparam int unsigned SRC_SEM = 0;
  localparam int unsigned SRC_REJECT = 1;
  localparam int unsigned SRC_OWED = 2;

  // Error grant, and whether it waits for the answer to the pending request of its thread
  typedef struct packed {
    logic     behind;
    sem_gnt_t grant;
  } reject_t;

  typedef enum logic [2:0] {
    PEND_NONE   = 3'd0,
    PEND_WAIT   = 3'd1,
    PEND_READY  = 3'd2,
    PEND_QUEUED = 3'd3,
    PEND_OWED   = 3'd4
  } pend_e;


  function automatic thread_t thread_index(thread_mask_t onehot);
    thread_t index;
    index = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (onehot[t]) begin
        index |= thread_t'(t);
      end
    end
    return index;
  endfunction

  function automatic sem_t sem_index(logic [NUM_SEMS-1:0] onehot);
    sem_t index;
    index = '0;
    for (int s = 0; s < NUM_SEMS; s++) begin
      if (onehot[s]) begin
        index |= sem_t'(s);
      end
    end
    return index;
  endfunction

  function automatic err_event_t make_event(err_kind_e kind, thread_t thread, sem_t sem);
    err_event_t event_out;
    event_out.valid  = 1'b1;
    event_out.kind   = kind;
    event_out.thread = thread;
    event_out.aux    = 16'(sem);
    return event_out;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------------------------

  logic                   req_hold_q;
  logic                   req_hold_d;
  logic                   rel_hold_q;
  logic                   rel_hold_d;
  logic [ERR_COUNT_W-1:0] reject_count;

  assign sem_req_ready_o = accept_i && !req_hold_q && (reject_count <= ERR_COUNT_W'(ERR_GRANTS - 2));
  assign sem_rel_ready_o = accept_i && !rel_hold_q;

  logic        req_valid_q;
  sem_req_t    req_q;
  logic        rel_valid_q;
  thread_t     rel_thread_q;
  sem_t        rel_sem_q;
  sem_op_e     rel_op_q;
  thread_end_t end_q        [END_SLOTS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      rel_valid_q <= 1'b0;
      end_q       <= '{default: thread_end_t'('0)};
      req_hold_q  <= 1'b0;
      rel_hold_q  <= 1'b0;
    end else begin
      req_valid_q <= sem_req_valid_i && sem_req_ready_o;
      rel_valid_q <= sem_rel_valid_i && sem_rel_ready_o;
      end_q       <= thread_end_i;
      req_hold_q  <= req_hold_d;
      rel_hold_q  <= rel_hold_d;
    end
  end

  // Thread state of the handshake cycle, so that no check starts from an input port
  logic req_match_in;
  logic req_match_q;
  logic req_turn_q;
  logic req_passed_q;
  logic rel_match_in;
  logic rel_match_q;
  logic rel_passed_q;

  assign req_match_in = thr_running_i[sem_req_data_i.thread]
      && (thr_stamp_i[sem_req_data_i.thread] == sem_req_data_i.seq[STAMP_W-1:0]);
  assign rel_match_in = thr_running_i[sem_rel_data_i.thread]
      && (thr_stamp_i[sem_rel_data_i.thread] == sem_rel_data_i.seq[STAMP_W-1:0]);

  always_ff @(posedge clk_i) begin
    if (sem_req_valid_i && sem_req_ready_o) begin
      req_q        <= sem_req_data_i;
      req_match_q  <= req_match_in;
      req_turn_q   <= thr_turn_i[sem_req_data_i.thread];
      req_passed_q <= thr_passed_i[sem_req_data_i.thread];
    end
    if (sem_rel_valid_i && sem_rel_ready_o) begin
      rel_thread_q <= sem_rel_data_i.thread;
      rel_sem_q    <= sem_rel_data_i.sem;
      rel_op_q     <= sem_rel_data_i.op;
      rel_match_q  <= rel_match_in;
      rel_passed_q <= thr_passed_i[sem_rel_data_i.thread];
    end
  end

  // Threads whose end applies in this cycle, as a mask for the per-thread state and as a compare
  // for single threads on the longer paths
  thread_mask_t ending;

  function automatic logic ends_now(thread_t thread, thread_end_t ends[END_SLOTS]);
    logic hit;
    hit = 1'b0;
    for (int i = 0; i < END_SLOTS; i++) begin
      hit |= ends[i].valid && (ends[i].thread == thread);
    end
    return hit;
  endfunction

  always_comb begin
    ending = '0;
    for (int i = 0; i < END_SLOTS; i++) begin
      if (end_q[i].valid) begin
        ending[end_q[i].thread] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Per-thread state and the semaphore table
  // ---------------------------------------------------------------------------------------------

  pend_e                       pend_q           [NUM_THREADS];
  pend_e                       pend_d           [NUM_THREADS];
  sem_t                        pend_sem_q       [NUM_THREADS];
  sem_t                        pend_sem_d       [NUM_THREADS];
  seq_t                        pend_seq_q       [NUM_THREADS];
  seq_t                        pend_seq_d       [NUM_THREADS];
  thread_mask_t                pend_parity_q;
  thread_mask_t                pend_parity_d;
  thread_mask_t                skipped_q;
  thread_mask_t                skipped_d;

  logic         [NUM_SEMS-1:0] owned;
  thread_t                     owner            [   NUM_SEMS];
  logic         [NUM_SEMS-1:0] waiting;
  thread_t                     head             [   NUM_SEMS];
  logic         [NUM_SEMS-1:0] parity_fail;
  thread_mask_t                linked;
  sem_t                        link_sem         [NUM_THREADS];

  logic                        pop_valid;
  sem_t                        pop_sem;
  logic                        pop_own;
  logic                        unlink_valid_q;
  thread_t                     unlink_thread_q;
  sem_t                        unlink_sem_q;
  logic                        unlink_go;
  logic                        append_valid_q;
  thread_t                     append_thread_q;
  sem_t                        append_sem_q;
  logic                        append_go;
  logic                        append_to_parity;
  logic         [NUM_SEMS-1:0] free_mask;
  logic                        clear_valid;
  sem_t                        clear_sem;

  adc_sem_table u_table (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .owned_o        (owned),
      .owner_o        (owner),
      .waiting_o      (waiting),
      .head_o         (head),
      .parity_fail_o  (parity_fail),
      .linked_o       (linked),
      .link_sem_o     (link_sem),
      .pop_valid_i    (pop_valid),
      .pop_sem_i      (pop_sem),
      .pop_own_i      (pop_own),
      .unlink_valid_i (unlink_go),
      .unlink_thread_i(unlink_thread_q),
      .unlink_sem_i   (unlink_sem_q),
      .append_valid_i (append_go),
      .append_thread_i(append_thread_q),
      .append_sem_i   (append_sem_q),
      .free_i         (free_mask),
      .clear_valid_i  (clear_valid),
      .clear_sem_i    (clear_sem)
  );

  thread_mask_t queued;
  thread_mask_t appending;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      queued[t]    = pend_q[t] == PEND_QUEUED;
      appending[t] = append_valid_q && (append_thread_q == thread_t'(t));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Release and skip check
  // ---------------------------------------------------------------------------------------------

  thread_t rel_thread;
  sem_t    rel_sem;
  logic    rel_match;
  logic    rel_holds;
  logic    rel_free;
  logic    rel_not_held;
  logic    rel_stale;
  logic    skip_go;
  logic    skip_cancel;

  assign rel_thread = rel_thread_q;
  assign rel_sem = rel_sem_q;
  assign rel_match = rel_match_q && !ends_now(rel_thread, end_q);
  assign rel_holds = owned[rel_sem] && (owner[rel_sem] == rel_thread);
  assign rel_stale = rel_valid_q && !rel_match;
  assign rel_free = rel_valid_q && rel_match && (rel_op_q == SEM_RELEASE) && !parity_fail[rel_sem]
      && rel_holds;
  assign rel_not_held = rel_valid_q && rel_match && (rel_op_q == SEM_RELEASE)
      && !parity_fail[rel_sem] && !rel_holds;
  assign skip_go = rel_valid_q && rel_match && (rel_op_q == SEM_SKIP) && !rel_passed_q
      && !skipped_q[rel_thread];
  assign skip_cancel = skip_go
      && ((pend_q[rel_thread] == PEND_WAIT) || (pend_q[rel_thread] == PEND_READY));

  // ---------------------------------------------------------------------------------------------
  // Request check
  // ---------------------------------------------------------------------------------------------

  thread_t req_thread;
  sem_t    req_sem;
  logic    req_ordered;
  logic    req_match;
  logic    req_passed;
  logic    req_ok;
  logic    req_held;
  logic    req_to_parity;
  logic    req_join;
  logic    req_append;
  logic    req_defer;
  logic    req_wait;
  logic    req_reject;
  logic    req_log;

  assign req_thread = req_q.thread;
  assign req_sem = req_q.sem;
  assign req_ordered = req_q.mode == SEM_ORDERED;
  assign req_match = req_match_q && !ends_now(req_thread, end_q);

  // A skip checked in the same cycle counts first
  assign req_passed = req_passed_q || skipped_q[req_thread]
      || (skip_go && (rel_thread == req_thread));
  assign req_held = owned[req_sem] && (owner[req_sem] == req_thread);

  assign req_ok = req_valid_q && req_match && (pend_q[req_thread] == PEND_NONE)
      && !(req_ordered && req_passed) && (parity_fail[req_sem] || !req_held);
  assign req_to_parity = req_ok && parity_fail[req_sem];
  assign req_join = req_ok && !parity_fail[req_sem] && (!req_ordered || req_turn_q);
  assign req_append = req_join && !linked[req_thread];
  assign req_defer = req_join && linked[req_thread];
  assign req_wait = req_ok && !parity_fail[req_sem] && req_ordered && !req_turn_q;
  assign req_reject = req_valid_q && !req_ok;
  assign req_log = req_reject;

  // ---------------------------------------------------------------------------------------------
  // Join of waiting requests whose turn has come
  // ---------------------------------------------------------------------------------------------

  logic         join_valid_q;
  thread_t      join_thread_q;
  sem_t         join_sem;
  thread_mask_t join_cand_d;
  thread_mask_t join_cand_q;
  thread_mask_t join_pick;
  logic         join_load;
  logic         join_alive;
  logic         join_to_parity;
  logic         join_append;
  logic         join_lost;

  // The 256-way pickers work on candidates registered a cycle earlier, and each pick is checked
  // again when it is used.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      join_cand_d[t] = (pend_q[t] == PEND_READY) && !linked[t];
    end
    if (join_valid_q) begin
      join_cand_d[join_thread_q] = 1'b0;
    end
    if (join_load) begin
      join_cand_d &= ~join_pick;
    end
  end

  assign join_alive = join_valid_q && (pend_q[join_thread_q] == PEND_READY) && !ends_now(
      join_thread_q, end_q
  ) && !(skip_cancel && (rel_thread == join_thread_q));
  // The semaphore of a ready request does not change until it joins or is cancelled
  assign join_sem = pend_sem_q[join_thread_q];
  assign join_to_parity = join_alive && parity_fail[join_sem];
  assign join_lost = join_alive && !parity_fail[join_sem] && req_append;
  assign join_append = join_alive && !parity_fail[join_sem] && !req_append;
  assign join_load = !join_lost;

  adc_rr_arb #(
      .N(NUM_THREADS)
  ) u_join_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (join_cand_q),
      .accept_i(join_load),
      .grant_o (join_pick)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      join_cand_q   <= '0;
      join_valid_q  <= 1'b0;
      join_thread_q <= '0;
    end else begin
      join_cand_q <= join_cand_d;
      if (join_load) begin
        join_valid_q  <= |join_cand_q;
        join_thread_q <= thread_index(join_pick);
      end
    end
  end

  // One append per cycle, the request path first. The append is registered and done in the next
  // cycle, where its thread is already QUEUED. An end or a parity failure of the queue in that
  // cycle stops it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      append_valid_q  <= 1'b0;
      append_thread_q <= '0;
      append_sem_q    <= '0;
    end else begin
      append_valid_q  <= req_append || join_append;
      append_thread_q <= req_append ? req_thread : join_thread_q;
      append_sem_q    <= req_append ? req_sem : join_sem;
    end
  end

  assign append_go = append_valid_q && !ends_now(
      append_thread_q, end_q
  ) && !parity_fail[append_sem_q];
  assign append_to_parity = append_valid_q && !ends_now(
      append_thread_q, end_q
  ) && parity_fail[append_sem_q];

  // ---------------------------------------------------------------------------------------------
  // Unlink of cancelled nodes: pick, read the node's semaphore, unlink
  // ---------------------------------------------------------------------------------------------

  thread_mask_t unlink_cand_d;
  thread_mask_t unlink_cand_q;
  thread_mask_t unlink_pick;
  logic         unlink_pick_valid_q;
  thread_t      unlink_pick_q;

  always_comb begin
    unlink_cand_d = linked & ~queued & ~unlink_pick;
    if (unlink_pick_valid_q) begin
      unlink_cand_d[unlink_pick_q] = 1'b0;
    end
    if (unlink_valid_q) begin
      unlink_cand_d[unlink_thread_q] = 1'b0;
    end
  end

  adc_rr_arb #(
      .N(NUM_THREADS)
  ) u_unlink_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (unlink_cand_q),
      .accept_i(1'b1),
      .grant_o (unlink_pick)
  );

  // A node popped and queued again between the pick and the unlink is live, and is left alone.
  // The unlink also waits for an append to the same queue, so that the append never depends on
  // it. A node that keeps waiting is dropped at the head at the latest.
  assign unlink_go = unlink_valid_q && !queued[unlink_thread_q]
      && !(append_valid_q && (append_sem_q == unlink_sem_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unlink_cand_q       <= '0;
      unlink_pick_valid_q <= 1'b0;
      unlink_pick_q       <= '0;
      unlink_valid_q      <= 1'b0;
      unlink_thread_q     <= '0;
      unlink_sem_q        <= '0;
    end else begin
      unlink_cand_q       <= unlink_cand_d;
      unlink_pick_valid_q <= |unlink_cand_q;
      unlink_pick_q       <= thread_index(unlink_pick);
      unlink_valid_q      <= unlink_pick_valid_q;
      unlink_thread_q     <= unlink_pick_q;
      unlink_sem_q        <= link_sem[unlink_pick_q];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Thread ends and parity resets
  // ---------------------------------------------------------------------------------------------

  logic    [NUM_SEMS-1:0] end_free;
  logic    [NUM_SEMS-1:0] end_complete;
  logic    [NUM_SEMS-1:0] revoke_pend_q;
  logic    [NUM_SEMS-1:0] revoke_pend_d;
  thread_t                revoke_thread_q[NUM_SEMS];
  thread_t                revoke_thread_d[NUM_SEMS];
  logic    [NUM_SEMS-1:0] parity_log_q;
  logic    [NUM_SEMS-1:0] parity_log_d;
  logic    [  AUTO_W-1:0] auto_pend_q;
  logic    [  AUTO_W-1:0] auto_pend_d;
  logic    [  AUTO_W-1:0] auto_add;

  // Held semaphores of ending threads
  always_comb begin
    end_free     = '0;
    end_complete = '0;
    for (int s = 0; s < NUM_SEMS; s++) begin
      for (int i = 0; i < END_SLOTS; i++) begin
        if (end_q[i].valid && owned[s] && !parity_fail[s] && (owner[s] == end_q[i].thread)) begin
          end_free[s]     = 1'b1;
          end_complete[s] = end_q[i].kind == END_COMPLETE;
        end
      end
    end
  end

  always_comb begin
    auto_add = '0;
    for (int s = 0; s < NUM_SEMS; s++) begin
      auto_add += AUTO_W'(end_free[s] && end_complete[s]);
    end
  end

  assign free_mask = end_free | (rel_free ? (NUM_SEMS'(1) << rel_sem) : '0);

  // Lowest failing entry is reset
  always_comb begin
    clear_valid = 1'b0;
    clear_sem   = '0;
    for (int s = NUM_SEMS - 1; s >= 0; s--) begin
      if (parity_fail[s]) begin
        clear_valid = 1'b1;
        clear_sem   = sem_t'(s);
      end
    end
  end

  thread_mask_t parity_hit;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      parity_hit[t] = clear_valid && linked[t] && (link_sem[t] == clear_sem)
          && (pend_q[t] == PEND_QUEUED);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Grant decision
  // ---------------------------------------------------------------------------------------------

  logic         [   NUM_SEMS-1:0] sem_cand;
  logic         [   NUM_SEMS-1:0] sem_pick;
  thread_mask_t                   owed_cand_d;
  thread_mask_t                   owed_cand_q;
  thread_mask_t                   owed_pick;
  logic         [    SOURCES-1:0] source_req;
  logic         [    SOURCES-1:0] source_pick;
  logic                           select_go;
  logic         [OUT_COUNT_W-1:0] out_count;
  logic                           out_empty;
  logic                           out_push;
  sem_gnt_t                       out_data;
  logic                           reject_empty;
  reject_t                        reject_head;
  reject_t                        reject_entry;
  logic                           reject_fresh_q;
  logic                           reject_hold_q;
  logic                           reject_push;
  logic                           reject_take;

  // Selected in one cycle, performed in the next
  logic                           grant_valid_q;
  logic         [    SOURCES-1:0] grant_source_q;
  sem_t                           grant_sem_q;
  thread_t                        grant_thread_q;
  thread_t                        grant_head_q;
  logic                           grant_pop;
  thread_t                        grant_head;
  logic                           grant_live;
  logic                           owed_live;

  // Select. The choice in flight is kept out, and the output buffer has room for it whatever
  // the ready input does, because only the perform stage pushes.
  always_comb begin
    for (int s = 0; s < NUM_SEMS; s++) begin
      sem_cand[s] = !owned[s] && waiting[s] && !parity_fail[s] && !revoke_pend_q[s];
    end
    if (grant_valid_q && grant_source_q[SRC_SEM]) begin
      sem_cand[grant_sem_q] = 1'b0;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      owed_cand_d[t] = (pend_q[t] == PEND_OWED) && !ending[t];
    end
    if (grant_valid_q && grant_source_q[SRC_OWED]) begin
      owed_cand_d[grant_thread_q] = 1'b0;
    end
    if (select_go && source_pick[SRC_OWED]) begin
      owed_cand_d &= ~owed_pick;
    end
  end

  assign source_req[SRC_SEM] = |sem_cand;
  // A reject of a second request for the semaphore of a pending request carries the same
  // semaphore and sequence number as the grant of the first, so it is held until the first is
  // answered. The hold is registered from the head of the buffer to keep the 256-way read of the
  // pending state off the select path, so such a reject waits one more cycle when it becomes the
  // head. No reject is selected while another one is in flight.
  assign source_req[SRC_REJECT] = !reject_empty
      && !(reject_head.behind && (reject_fresh_q || reject_hold_q))
      && !(grant_valid_q && grant_source_q[SRC_REJECT]);
  assign source_req[SRC_OWED] = |owed_cand_q;
  assign select_go = (out_count <= OUT_COUNT_W'(OUT_GRANTS - 2)) && (|source_req);

  adc_rr_arb #(
      .N(SOURCES)
  ) u_source_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (source_req),
      .accept_i(select_go),
      .grant_o (source_pick)
  );

  adc_rr_arb #(
      .N(NUM_SEMS)
  ) u_sem_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (sem_cand),
      .accept_i(select_go && source_pick[SRC_SEM]),
      .grant_o (sem_pick)
  );

  adc_rr_arb #(
      .N(NUM_THREADS)
  ) u_owed_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (owed_cand_q),
      .accept_i(select_go && source_pick[SRC_OWED]),
      .grant_o (owed_pick)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_cand_q    <= '0;
      grant_valid_q  <= 1'b0;
      grant_source_q <= '0;
      grant_sem_q    <= '0;
      grant_thread_q <= '0;
      grant_head_q   <= '0;
    end else begin
      owed_cand_q    <= owed_cand_d;
      grant_valid_q  <= select_go;
      grant_source_q <= source_pick;
      grant_sem_q    <= sem_index(sem_pick);
      grant_thread_q <= thread_index(owed_pick);
      grant_head_q   <= head[sem_index(sem_pick)];
    end
  end

  // Perform. The head is read at the select, so a queue whose head an unlink removed since then,
  // or an entry failing parity, gives up the slot. A head whose request was cancelled, or whose thread ends now, is only dropped.
  assign grant_pop = grant_valid_q && grant_source_q[SRC_SEM] && waiting[grant_sem_q]
      && !parity_fail[grant_sem_q] && (head[grant_sem_q] == grant_head_q);
  assign grant_head = grant_head_q;
  assign grant_live = grant_pop && (pend_q[grant_head] == PEND_QUEUED) && !ends_now(
      grant_head, end_q
  );
  assign owed_live = grant_valid_q && grant_source_q[SRC_OWED]
      && (pend_q[grant_thread_q] == PEND_OWED)
      && !ends_now(
      grant_thread_q, end_q
  );
  assign reject_take = grant_valid_q && grant_source_q[SRC_REJECT];

  assign pop_valid = grant_pop;
  assign pop_sem = grant_sem_q;
  assign pop_own = grant_live;

  always_comb begin
    out_push = 1'b0;
    out_data = '0;
    if (grant_live) begin
      out_push        = 1'b1;
      out_data.status = GNT_OK;
      out_data.sem    = grant_sem_q;
      out_data.seq    = pend_seq_q[grant_head];
      out_data.thread = grant_head;
    end else if (reject_take) begin
      out_push = 1'b1;
      out_data = reject_head.grant;
    end else if (owed_live) begin
      out_push        = 1'b1;
      out_data.status = pend_parity_q[grant_thread_q] ? GNT_ERR_PARITY : GNT_ERR_REQUEST;
      out_data.sem    = pend_sem_q[grant_thread_q];
      out_data.seq    = pend_seq_q[grant_thread_q];
      out_data.thread = grant_thread_q;
    end
  end

  // Error grants of rejected requests, in request order
  always_comb begin
    reject_entry.behind       = req_match && (pend_q[req_thread] != PEND_NONE)
        && (pend_sem_q[req_thread] == req_sem);
    reject_entry.grant.status = req_match ? GNT_ERR_REQUEST : GNT_ERR_THREAD;
    reject_entry.grant.sem = req_sem;
    reject_entry.grant.seq = req_q.seq;
    reject_entry.grant.thread = req_thread;
  end

  assign reject_push = req_reject;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reject_fresh_q <= 1'b0;
      reject_hold_q  <= 1'b0;
    end else begin
      reject_fresh_q <= reject_take || (reject_push && reject_empty);
      reject_hold_q  <= reject_head.behind && (pend_q[reject_head.grant.thread] != PEND_NONE);
    end
  end

  adc_fifo #(
      .WIDTH($bits(reject_t)),
      .DEPTH(ERR_GRANTS)
  ) u_reject_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (reject_push),
      .data_i (reject_entry),
      // The ready rule keeps two places free, so the full flag is not needed.
      /* verilator lint_off PINCONNECTEMPTY */
      .full_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .pop_i  (reject_take),
      .data_o (reject_head),
      .empty_o(reject_empty),
      .count_o(reject_count)
  );

  // Output buffer, so that no decision depends on the ready input
  sem_gnt_t out_head;

  adc_fifo #(
      .WIDTH($bits(sem_gnt_t)),
      .DEPTH(OUT_GRANTS)
  ) u_out_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (out_push),
      .data_i (out_data),
      .pop_i  (sem_gnt_valid_o && sem_gnt_ready_i),
      // The select stage keeps one place free, so the full flag is not needed.
      /* verilator lint_off PINCONNECTEMPTY */
      .full_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .data_o (out_head),
      .empty_o(out_empty),
      .count_o(out_count)
  );

  assign sem_gnt_valid_o = !out_empty;
  assign sem_gnt_data_o  = out_head;

  // ---------------------------------------------------------------------------------------------
  // Per-thread next state
  // ---------------------------------------------------------------------------------------------

  always_comb begin
    pend_d        = pend_q;
    pend_sem_d    = pend_sem_q;
    pend_seq_d    = pend_seq_q;
    pend_parity_d = pend_parity_q;
    skipped_d     = skipped_q;

    for (int t = 0; t < NUM_THREADS; t++) begin
      if (pend_q[t] == PEND_WAIT && thr_turn_i[t]) begin
        pend_d[t] = PEND_READY;
      end
    end

    if (grant_live) begin
      pend_d[grant_head] = PEND_NONE;
    end
    if (owed_live) begin
      pend_d[grant_thread_q] = PEND_NONE;
    end

    if (join_append) begin
      pend_d[join_thread_q] = PEND_QUEUED;
    end else if (join_to_parity) begin
      pend_d[join_thread_q]        = PEND_OWED;
      pend_parity_d[join_thread_q] = 1'b1;
    end

    if (skip_go) begin
      skipped_d[rel_thread] = 1'b1;
    end
    if (skip_cancel) begin
      pend_d[rel_thread]        = PEND_OWED;
      pend_parity_d[rel_thread] = 1'b0;
    end

    if (req_ok) begin
      pend_sem_d[req_thread]    = req_sem;
      pend_seq_d[req_thread]    = req_q.seq;
      pend_parity_d[req_thread] = 1'b1;
      if (req_to_parity) begin
        pend_d[req_thread] = PEND_OWED;
      end else if (req_append) begin
        pend_d[req_thread] = PEND_QUEUED;
      end else if (req_defer) begin
        pend_d[req_thread] = PEND_READY;
      end else begin
        pend_d[req_thread] = PEND_WAIT;
      end
    end

    if (append_to_parity) begin
      pend_d[append_thread_q]        = PEND_OWED;
      pend_parity_d[append_thread_q] = 1'b1;
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      if (parity_hit[t]) begin
        pend_d[t]        = PEND_OWED;
        pend_parity_d[t] = 1'b1;
      end
      if (ending[t]) begin
        pend_d[t]    = PEND_NONE;
        skipped_d[t] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q        <= '{default: PEND_NONE};
      pend_parity_q <= '0;
      skipped_q     <= '0;
    end else begin
      pend_q        <= pend_d;
      pend_parity_q <= pend_parity_d;
      skipped_q     <= skipped_d;
    end
  end

  // Semaphore and sequence number of a pending request, read only while it is pending
  always_ff @(posedge clk_i) begin
    pend_sem_q <= pend_sem_d;
    pend_seq_q <= pend_seq_d;
  end

  // ---------------------------------------------------------------------------------------------
  // Logs and counts
  // ---------------------------------------------------------------------------------------------

  err_event_t req_event;
  err_event_t rel_event;
  logic       report_valid;
  logic       report_parity;
  sem_t       report_sem;
  err_event_t report_event;
  logic       report_slot1;
  logic       report_lost;
  err_event_t err_d         [2];
  err_event_t err_q         [2];

  always_comb begin
    req_event = '0;
    if (req_log) begin
      req_event = make_event(req_match ? ERR_SEM_REQUEST : ERR_SEM_THREAD, req_thread, req_sem);
    end
    rel_event = '0;
    if (rel_stale) begin
      rel_event = make_event(ERR_SEM_STALE, rel_thread, rel_sem);
    end else if (rel_not_held) begin
      rel_event = make_event(ERR_SEM_REQUEST, rel_thread, rel_sem);
    end else if (skip_cancel) begin
      rel_event = make_event(ERR_SEM_REQUEST, rel_thread, pend_sem_q[rel_thread]);
    end
  end

  // One parity or revoke entry per cycle, lowest semaphore first, parity before revoke. It uses
  // slot 1 in a cycle without a release or skip error, because the request path is too late to
  // decide on.
  always_comb begin
    report_valid  = 1'b0;
    report_parity = 1'b0;
    report_sem    = '0;
    for (int s = NUM_SEMS - 1; s >= 0; s--) begin
      if (revoke_pend_q[s]) begin
        report_valid = 1'b1;
        report_sem   = sem_t'(s);
      end
    end
    for (int s = NUM_SEMS - 1; s >= 0; s--) begin
      if (parity_log_q[s]) begin
        report_valid  = 1'b1;
        report_parity = 1'b1;
        report_sem    = sem_t'(s);
      end
    end
    report_event = report_parity ? make_event(ERR_PARITY_SEM, '0, report_sem) :
        make_event(ERR_SEM_REVOKE, revoke_thread_q[report_sem], report_sem);
    report_slot1 = report_valid && !rel_event.valid;
    report_lost = report_valid && rel_event.valid;
  end

  always_comb begin
    err_d[0] = req_event;
    err_d[1] = report_slot1 ? report_event : rel_event;

    revoke_pend_d   = revoke_pend_q;
    revoke_thread_d = revoke_thread_q;
    parity_log_d    = parity_log_q;
    if (report_slot1) begin
      if (report_parity) begin
        parity_log_d[report_sem] = 1'b0;
      end else begin
        revoke_pend_d[report_sem] = 1'b0;
      end
    end
    for (int s = 0; s < NUM_SEMS; s++) begin
      if (end_free[s] && !end_complete[s]) begin
        revoke_pend_d[s]   = 1'b1;
        revoke_thread_d[s] = owner[s];
      end
    end
    if (clear_valid) begin
      parity_log_d[clear_sem] = 1'b1;
    end

    auto_pend_d = auto_pend_q + auto_add - AUTO_W'(auto_pend_q != '0);

    // A join or log entry that lost its slot gets it back by holding its channel
    req_hold_d  = join_lost;
    rel_hold_d  = report_lost;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      revoke_pend_q        <= '0;
      revoke_thread_q      <= '{default: '0};
      parity_log_q         <= '0;
      auto_pend_q          <= '0;
      err_q                <= '{default: err_event_t'('0)};
      pass_valid_o         <= 1'b0;
      pass_thread_o        <= '0;
      grant_count_o        <= 1'b0;
      auto_release_count_o <= 1'b0;
    end else begin
      revoke_pend_q   <= revoke_pend_d;
      revoke_thread_q <= revoke_thread_d;
      parity_log_q    <= parity_log_d;
      auto_pend_q     <= auto_pend_d;
      err_q           <= err_d;
      pass_valid_o    <= skip_go;
      if (skip_go) begin
        pass_thread_o <= rel_thread;
      end
      grant_count_o        <= sem_gnt_valid_o && sem_gnt_ready_i && (out_head.status == GNT_OK);
      auto_release_count_o <= auto_pend_q != '0;
    end
  end

  assign err_o = err_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

  `ADC_HANDSHAKE(GrantHeld, sem_gnt_valid_o, sem_gnt_ready_i, sem_gnt_data_o)
  `ADC_KNOWN(GrantKnown, sem_gnt_valid_o, sem_gnt_data_o)
  `ADC_HANDSHAKE(RequestHeld, sem_req_valid_i, sem_req_ready_o, sem_req_data_i)
  `ADC_HANDSHAKE(ReleaseHeld, sem_rel_valid_i, sem_rel_ready_o, sem_rel_data_i)
  `ADC_KNOWN(RequestKnown, sem_req_valid_i && sem_req_ready_o, sem_req_data_i)
  `ADC_KNOWN(ReleaseKnown, sem_rel_valid_i && sem_rel_ready_o, sem_rel_data_i)
  `ADC_NEVER(TakenWithoutAccept, !accept_i && (sem_req_ready_o || sem_rel_ready_o))
  `ADC_ASSERT(OneRequestOutcome, req_ok |-> $onehot
                                 ({req_to_parity, req_append, req_defer, req_wait}))
  `ADC_ASSERT(OneGrantPerCycle, $onehot0({grant_live, reject_take, owed_live}))
  `ADC_ASSERT(OneSource, grant_valid_q |-> $onehot(grant_source_q))
  `ADC_NEVER(RejectFromEmpty, reject_take && reject_empty)
  `ADC_NEVER(GrantOfOwned, grant_pop && owned[grant_sem_q])
  `ADC_NEVER(RejectOverflow, reject_push && (reject_count == ERR_COUNT_W'(ERR_GRANTS)))
  `ADC_NEVER(QueuedNotLinked, (queued & ~linked & ~appending) != '0)
  `ADC_NEVER(TwoAppends, req_append && join_append)
  `ADC_NEVER(AutoCountOverflow, 32'(auto_pend_q) + 32'(auto_add) >= (32'(1) << AUTO_W))
  `ADC_NEVER(PassTwice, skip_go && (rel_passed_q || skipped_q[rel_thread]))

  `ADC_COVER(ParityReset, clear_valid)
  `ADC_COVER(SkipCancels, skip_cancel)
  `ADC_COVER(JoinWaits, join_lost)
  `ADC_COVER(LogWaits, report_lost)
  `ADC_COVER(CancelledHeadDropped, grant_pop && !grant_live)
  `ADC_COVER(SlotGivenUp, grant_valid_q && grant_source_q[SRC_SEM] && !grant_pop)
  `ADC_COVER(FourEnds, end_q[0].valid && end_q[1].valid && end_q[2].valid && end_q[3].valid)
  `ADC_COVER(DeferredJoin, req_defer)

endmodule
