// Join and append stage of the semaphore unit
//
// A ready thread, whose ordered request waited for its turn, is picked round-robin and joins its
// queue through the single append of a cycle. A request that joins at once has the append first,
// and a join that loses the slot keeps it for the next cycle. The append is registered and done
// in the next cycle, unless the thread ends or the queue fails parity.
module adc_sem_join
  import adc_pkg::*;
  import adc_sem_pkg::*;
(
    input logic clk_i,
    // The assertion macros also sample the reset, in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Thread state
    input thread_mask_t                ready_i,
    input thread_mask_t                linked_i,
    input sem_t                        pend_sem_i   [NUM_THREADS],
    input thread_mask_t                ending_i,
    input thread_mask_t                cancel_i,
    input logic         [NUM_SEMS-1:0] parity_fail_i,
    input thread_end_t                 end_i        [  END_SLOTS],

    // Append of the request checked in this cycle
    input logic    req_append_i,
    input thread_t req_thread_i,
    input sem_t    req_sem_i,

    // Join of this cycle
    output thread_mask_t join_here_o,
    output logic         join_fail_o,
    output logic         join_lost_o,

    // Append to the table
    output logic                   append_valid_o,
    output thread_t                append_thread_o,
    output sem_t                   append_sem_o,
    output logic    [NUM_SEMS-1:0] append_sem_hot_o,
    output logic                   append_try_o,
    output logic                   append_go_o,
    output logic                   append_to_parity_o
);

  `include "adc_assert.svh"

  logic                        join_new_valid_q;
  thread_t                     join_new_thread_q;
  thread_mask_t                join_new_hot;
  sem_t                        join_new_sem;
  join_slot_t                  join_new;
  join_slot_t                  join_old_q;
  logic                        join_load_q;
  join_slot_t                  join_slot;
  logic                        join_valid;
  thread_t                     join_thread;
  thread_mask_t                join_hot;
  sem_t                        join_sem;
  logic                        join_fail;
  thread_mask_t                join_cand_d;
  thread_mask_t                join_cand_q;
  logic                        join_taken_q;
  logic                        join_pick_valid;
  thread_t                     join_pick_thread;
  logic                        join_load;
  logic                        join_alive;
  logic                        join_lost;
  logic                        join_append;
  logic                        append_valid_q;
  thread_t                     append_thread_q;
  (* dont_touch = "true" *)
  thread_t                     append_end_thread_q;
  logic                        append_ends;
  sem_t                        append_sem_q;
  logic         [NUM_SEMS-1:0] append_sem_hot_q;
  logic                        append_fail;

  // The semaphore of a new pick is read in the cycle after the pick, through the picker's one-hot
  // copy of it. A ready request keeps its semaphore until it joins or is cancelled, and a
  // cancelled thread cannot be ready again one cycle later, so the read finds the semaphore the
  // thread had at the pick. Carried up the picker's tree, the semaphore made the longest path
  // of the pick.
  always_comb begin
    join_new_sem = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (join_new_hot[t]) begin
        join_new_sem |= pend_sem_i[t];
      end
    end
  end

  assign join_new.valid  = join_new_valid_q;
  assign join_new.thread = join_new_thread_q;
  assign join_new.sem    = join_new_sem;

  // A join that loses its append slot keeps it for the next cycle. Both the new pick and the
  // slot as it was are registered, and a registered flag chooses, because the decision to keep
  // the slot comes too late to steer every bit of it. The thread is decoded behind the choice,
  // which is shorter than a decode behind the picker.
  assign join_slot   = join_load_q ? join_new : join_old_q;
  assign join_valid  = join_slot.valid;
  assign join_thread = join_slot.thread;
  assign join_hot    = join_valid ? (NUM_THREADS'(1) << join_thread) : '0;
  assign join_sem    = join_slot.sem;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      join_here_o[t] = join_hot[t] && ready_i[t] && !ending_i[t] && !cancel_i[t];
    end
  end

  // The pick in the slot is kept out of the next cycle's candidates. The picker itself keeps the
  // pick taken in the previous cycle out of this one.
  assign join_cand_d = ready_i & ~linked_i & ~join_hot;

  assign join_alive  = join_here_o != '0;
  assign join_fail   = parity_fail_i[join_sem];
  assign join_lost   = join_alive && !join_fail && req_append_i;
  assign join_append = join_alive && !join_fail && !req_append_i;
  assign join_load   = !join_lost;
  assign join_fail_o = join_fail;
  assign join_lost_o = join_lost;

  // The picker builds the picks for a taken and a kept slot side by side, because the taken flag
  // could not reach all 256 positions in time and now only chooses between the two at the
  // output. It also keeps a mask of its last pick, so the index in join_new_thread_q feeds none of
  // the picker's logic.
  adc_sem_pick #(
      .N          (NUM_THREADS),
      .SPLIT_TAKEN(1'b1)
  ) u_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (join_cand_q),
      .data_i       ('{default: '0}),
      .taken_i      (join_taken_q),
      .taken_index_i(join_new_thread_q),
      .valid_o      (join_pick_valid),
      .index_o      (join_pick_thread),
      /* verilator lint_off PINCONNECTEMPTY */
      .data_o       (),
      /* verilator lint_on PINCONNECTEMPTY */
      .last_hot_o   (join_new_hot)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      join_cand_q <= '0;
      join_load_q <= 1'b1;
      join_taken_q <= 1'b0;
      join_new_valid_q <= 1'b0;
      join_new_thread_q <= '0;
      join_old_q <= '0;
    end else begin
      join_cand_q <= join_cand_d;
      join_load_q <= join_load;
      join_taken_q <= join_load && join_pick_valid;
      join_new_valid_q <= join_pick_valid;
      join_new_thread_q <= join_pick_thread;
      join_old_q <= join_slot;
    end
  end

  // One append per cycle, the request path first. The append is registered and done in the next
  // cycle, where its thread is already QUEUED. An end or a parity failure of the queue in that
  // cycle stops it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      append_valid_q  <= 1'b0;
      append_thread_q <= '0;
      append_end_thread_q <= '0;
      append_sem_q    <= '0;
      append_sem_hot_q <= NUM_SEMS'(1);
    end else begin
      append_valid_q  <= req_append_i || join_append;
      append_thread_q <= req_append_i ? req_thread_i : join_thread;
      append_end_thread_q <= req_append_i ? req_thread_i : join_thread;
      append_sem_q    <= req_append_i ? req_sem_i : join_sem;
      append_sem_hot_q <= NUM_SEMS'(1) << (req_append_i ? req_sem_i : join_sem);
    end
  end

  // The end compare reads its own copy of the thread, because the original feeds the pointer
  // writes of every entry and node, and its buffer tree lay ahead of the append decision.
  assign append_ends        = ends_now(append_end_thread_q, end_i);

  // The semaphore of the append is also kept one-hot, because it selects the tail in the table
  // and the full build has no time for a binary decode ahead of the pointer writes.
  assign append_fail        = (parity_fail_i & append_sem_hot_q) != '0;
  assign append_try_o       = append_valid_q && !append_ends;
  assign append_go_o        = append_valid_q && !append_ends && !append_fail;
  assign append_to_parity_o = append_valid_q && !append_ends && append_fail;

  assign append_valid_o     = append_valid_q;
  assign append_thread_o    = append_thread_q;
  assign append_sem_o       = append_sem_q;
  assign append_sem_hot_o   = append_sem_hot_q;

  `ADC_NEVER(TwoAppends, req_append_i && join_append)
  `ADC_NEVER(JoinSemMoved, join_alive && (join_sem != pend_sem_i[join_thread]))
  `ADC_ASSERT(JoinNewHot,
              join_new_hot == (join_new_valid_q ? (NUM_THREADS'(1) << join_new_thread_q) : '0))

  `ADC_ASSERT(AppendEndThread, append_end_thread_q == append_thread_q)

  `ADC_COVER(JoinWaits, join_lost)

endmodule
