// Release and skip check of the semaphore unit
//
// A registered release frees its semaphore when its thread still matches and owns it, and a
// registered skip passes the turn and cancels an ordered request that still waits for it. The
// skip terms are formed per thread, because every thread's pending state depends on them.
module adc_sem_release
  import adc_pkg::*;
  import adc_sem_pkg::*;
(
    input logic clk_i,
    // The assertion macros also sample the reset, in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Registered message
    input logic                        valid_i,
    input logic                        match_i,
    input logic                        passed_i,
    input sem_op_e                     op_i,
    input thread_t                     thread_i,
    input thread_mask_t                thread_hot_i,
    input logic         [NUM_SEMS-1:0] sem_hot_i,
    input thread_t                     owner_low_i,
    input thread_t                     owner_high_i,

    // Ends applied in this cycle
    input thread_end_t  end_i   [END_SLOTS],
    input thread_mask_t ending_i,

    // Semaphore table and per-thread state
    input logic         [NUM_SEMS-1:0] owned_i,
    input thread_t                     owner_i      [   NUM_SEMS],
    input logic         [NUM_SEMS-1:0] parity_fail_i,
    input pend_e                       pend_i       [NUM_THREADS],
    input thread_mask_t                skipped_i,

    // Outcomes
    output logic                        stale_o,
    output logic                        not_held_o,
    output logic         [NUM_SEMS-1:0] free_hot_o,
    output thread_mask_t                skip_here_o,
    output thread_mask_t                cancel_here_o,
    output logic                        skip_go_o,
    output logic                        skip_cancel_o
);

  `include "adc_assert.svh"

  logic                match;
  logic                holds;
  logic                free;
  logic                sem_fail;
  logic [NUM_SEMS-1:0] owner_is;

  assign match = match_i && !ends_now(thread_i, end_i);

  // The entry is read through the one-hot copy of the semaphore, with the owner compared on every
  // entry, because a binary select of the entry lay ahead of the error slot and the revoke log.
  always_comb begin
    for (int s = 0; s < NUM_SEMS; s++) begin
      owner_is[s] = owned_i[s] && (owner_i[s] == ((s < NUM_SEMS / 2) ? owner_low_i : owner_high_i));
    end
  end

  assign holds = (owner_is & sem_hot_i) != '0;
  assign sem_fail = (parity_fail_i & sem_hot_i) != '0;
  assign stale_o = valid_i && !match;
  assign free = valid_i && match && (op_i == SEM_RELEASE) && !sem_fail && holds;
  assign not_held_o = valid_i && match && (op_i == SEM_RELEASE) && !sem_fail && !holds;

  // The freed semaphore is formed per entry from its owner compare, and the log leaves out an
  // entry that fails parity. The OR over the entries and its broadcast back to them lay behind
  // the parity trees ahead of the entry writes.
  always_comb begin
    for (int s = 0; s < NUM_SEMS; s++) begin
      free_hot_o[s] = valid_i && match && (op_i == SEM_RELEASE) && sem_hot_i[s] && owner_is[s];
    end
  end

  // Skips
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      skip_here_o[t] = valid_i && thread_hot_i[t] && match_i && !ending_i[t] && (op_i == SEM_SKIP)
          && !passed_i && !skipped_i[t];
      cancel_here_o[t] = skip_here_o[t] && ((pend_i[t] == PEND_WAIT) || (pend_i[t] == PEND_READY));
    end
  end

  // The cancel that takes error slot 1 is formed from the release's own thread, with its end
  // checked by compare rather than through the per-thread end mask. The OR over cancel_here_o put
  // the end decode and a 256-wide OR ahead of the revoke log.
  thread_mask_t skip_waiting;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      skip_waiting[t] = !skipped_i[t] && ((pend_i[t] == PEND_WAIT) || (pend_i[t] == PEND_READY));
    end
  end

  assign skip_go_o = |skip_here_o;
  assign skip_cancel_o = valid_i && match && (op_i == SEM_SKIP) && !passed_i
      && ((thread_hot_i & skip_waiting) != '0);

  `ADC_ASSERT(SkipCancelSame, skip_cancel_o == (cancel_here_o != '0))
  `ADC_ASSERT(ReleaseFreeSame, (free_hot_o & ~parity_fail_i) == (free ? sem_hot_i : '0))

endmodule
