// Per-thread state of the semaphore unit
//
// Each thread keeps the state of its pending request, the semaphore it waits for, a parity flag,
// whether it has skipped, and a count of held error grants for second requests of the pending
// request's semaphore. The outcomes of the request check and of the join depend on the
// table and come late in the cycle, so they are not written into the 256 threads in that cycle.
// Each goes to a small overlay register with a one-hot thread mask, which the next cycle reads
// in place of the thread's own state and folds into it.
module adc_sem_state
  import adc_pkg::*;
  import adc_sem_pkg::*;
(
    input logic clk_i,
    // The assertion macros also sample the reset, in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Events of this cycle, per thread
    input thread_mask_t ending_i,
    input thread_mask_t turn_i,
    input thread_mask_t linked_i,
    input thread_mask_t cleared_i,
    input thread_mask_t req_free_i,
    input sem_t         req_sem_i,
    input thread_mask_t skip_i,
    input thread_mask_t cancel_i,
    input thread_mask_t join_here_i,

    // Grants, owed grants and failed appends
    input logic         grant_live_i,
    input thread_mask_t pop_head_sel_i,
    input logic         owed_live_i,
    input thread_t      owed_thread_i,
    input logic         append_to_parity_i,
    input thread_t      append_thread_i,

    // Held error grant counted for the request being checked, and a held grant performed
    input logic         held_add_i,
    input thread_mask_t held_hot_i,
    input thread_t      held_thread_i,
    input logic         held_live_i,

    // Whether the thread of a one-hot select is queued, for the unlink
    input  thread_mask_t read_hot_i,
    output logic         read_queued_o,

    // Late outcomes of the request check and the join
    input logic req_sem_fail_i,
    input logic req_sem_held_i,
    input logic req_may_join_i,
    input logic join_fail_i,
    input logic req_append_i,

    // State as the rest of the unit reads it, with the overlay applied
    output pend_e        pend_o       [NUM_THREADS],
    output thread_mask_t pend_parity_o,
    output thread_mask_t skipped_o,
    output sem_t         pend_sem_o   [NUM_THREADS],
    output thread_mask_t held_o,
    output thread_mask_t held_full_o
);

  `include "adc_assert.svh"

  pend_e        pend_q            [NUM_THREADS];
  pend_e        pend_d            [NUM_THREADS];
  sem_t         pend_sem_q        [NUM_THREADS];
  sem_t         pend_sem_d        [NUM_THREADS];
  thread_mask_t pend_parity_q;
  thread_mask_t pend_parity_d;
  thread_mask_t skipped_q;
  thread_mask_t skipped_d;

  // Overlay of the last cycle's request and join outcomes
  thread_mask_t req_over_hot_q;
  thread_mask_t join_over_hot_q;
  logic         join_over_fail_q;
  pend_e        req_over_state_q;
  pend_e        req_over_state_d;
  pend_e        join_over_state_q;
  pend_e        join_over_state_d;

  // The request's outcome arrives late and is read by every thread, so each group of threads
  // reads its own copy of the overlay state. dont_touch keeps synthesis from merging the copies,
  // and they all load one kept net.
  localparam int unsigned OVER_GROUP_W = (NUM_THREADS < 16) ? NUM_THREADS : 16;
  localparam int unsigned OVER_GROUPS = NUM_THREADS / OVER_GROUP_W;

  (* keep *)pend_e req_over_state_keep;
  pend_e req_over_copy       [OVER_GROUPS];

  assign req_over_state_keep = req_over_state_d;

  for (genvar g = 0; g < int'(OVER_GROUPS); g++) begin : g_over_copy
    (* dont_touch = "true" *)
    pend_e req_over_copy_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        req_over_copy_q <= PEND_NONE;
      end else begin
        req_over_copy_q <= req_over_state_keep;
      end
    end

    assign req_over_copy[g] = req_over_copy_q;

    `ADC_ASSERT(OverlayCopy, req_over_copy_q == req_over_state_q)
  end

  // Overlaid state
  pend_e        pend        [NUM_THREADS];
  thread_mask_t pend_parity;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      pend[t] = req_over_hot_q[t] ? req_over_copy[t/OVER_GROUP_W]
          : join_over_hot_q[t] ? join_over_state_q : pend_q[t];
      pend_parity[t] = pend_parity_q[t] || (join_over_hot_q[t] && join_over_fail_q);
    end
  end

  assign pend_o        = pend;
  assign pend_parity_o = pend_parity;
  assign skipped_o     = skipped_q;
  assign pend_sem_o    = pend_sem_q;

  // Queued flag of one thread. The three sources are read through the select from registers, and
  // the overlay's state only chooses at the end, because it is late and the unlink that reads
  // the flag reaches every entry of the table.
  thread_mask_t own_queued;
  logic         read_req_over;
  logic         read_join_over;
  logic         read_own_queued;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      own_queued[t] = pend_q[t] == PEND_QUEUED;
    end
  end

  assign read_req_over = (req_over_hot_q & read_hot_i) != '0;
  assign read_join_over = (join_over_hot_q & read_hot_i) != '0;
  assign read_own_queued = (own_queued & read_hot_i) != '0;
  assign read_queued_o   = read_req_over ? (req_over_state_q == PEND_QUEUED)
      : read_join_over ? (join_over_state_q == PEND_QUEUED) : read_own_queued;

  // Early per-thread events
  thread_mask_t grant_here;
  thread_mask_t owed_here;
  thread_mask_t append_fail_here;
  thread_mask_t parity_hit;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      grant_here[t] = grant_live_i && pop_head_sel_i[t];
      owed_here[t] = owed_live_i && (owed_thread_i == thread_t'(t));
      append_fail_here[t] = append_to_parity_i && (append_thread_i == thread_t'(t));
      parity_hit[t] = cleared_i[t] && (pend[t] == PEND_QUEUED);
    end
  end

  // Threads whose next state is the request's or the join's outcome. These selects come from
  // early terms, and the outcome itself goes only to the overlay.
  thread_mask_t req_sel;
  thread_mask_t join_sel;
  logic         req_linked;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      req_sel[t] = req_free_i[t] && !append_fail_here[t] && !parity_hit[t];
      join_sel[t] = (pend[t] == PEND_READY) && join_here_i[t] && !cancel_i[t]
          && !append_fail_here[t] && !parity_hit[t];
    end
  end

  assign req_linked = (req_free_i & linked_i) != '0;

  always_comb begin
    if (req_sem_fail_i) begin
      req_over_state_d = PEND_OWED;
    end else if (req_sem_held_i) begin
      req_over_state_d = PEND_NONE;
    end else if (!req_may_join_i) begin
      req_over_state_d = PEND_WAIT;
    end else begin
      req_over_state_d = req_linked ? PEND_READY : PEND_QUEUED;
    end
    if (join_fail_i) begin
      join_over_state_d = PEND_OWED;
    end else begin
      join_over_state_d = req_append_i ? PEND_READY : PEND_QUEUED;
    end
  end

  // Next state from the overlaid state. The outcomes of this cycle's request and join are left
  // out, and the thread's own register may take any value, since the overlay stands for it in
  // the next cycle.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      pend_d[t]        = pend[t];
      pend_sem_d[t]    = pend_sem_q[t];
      pend_parity_d[t] = pend_parity[t];
      skipped_d[t]     = skipped_q[t] || skip_i[t];

      case (pend[t])
        PEND_NONE: begin
          // The semaphore and flag are written for a rejected request too, because they are
          // only read while a request is pending.
          if (req_free_i[t]) begin
            pend_sem_d[t]    = req_sem_i;
            pend_parity_d[t] = 1'b1;
          end
        end
        PEND_WAIT: begin
          if (cancel_i[t]) begin
            pend_d[t]        = PEND_OWED;
            pend_parity_d[t] = 1'b0;
          end else if (turn_i[t]) begin
            pend_d[t] = PEND_READY;
          end
        end
        PEND_READY: begin
          if (cancel_i[t]) begin
            pend_d[t]        = PEND_OWED;
            pend_parity_d[t] = 1'b0;
          end
        end
        PEND_QUEUED: begin
          if (grant_here[t]) begin
            pend_d[t] = PEND_NONE;
          end
        end
        PEND_OWED: begin
          if (owed_here[t]) begin
            pend_d[t] = PEND_NONE;
          end
        end
        default: begin
        end
      endcase

      if (append_fail_here[t] || parity_hit[t]) begin
        pend_d[t]        = PEND_OWED;
        pend_parity_d[t] = 1'b1;
      end
      if (ending_i[t]) begin
        pend_d[t]    = PEND_NONE;
        skipped_d[t] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q            <= '{default: PEND_NONE};
      pend_parity_q     <= '0;
      skipped_q         <= '0;
      req_over_hot_q    <= '0;
      req_over_state_q  <= PEND_NONE;
      join_over_hot_q   <= '0;
      join_over_state_q <= PEND_NONE;
      join_over_fail_q  <= 1'b0;
    end else begin
      pend_q            <= pend_d;
      pend_parity_q     <= pend_parity_d;
      skipped_q         <= skipped_d;
      req_over_hot_q    <= req_sel;
      req_over_state_q  <= req_over_state_keep;
      join_over_hot_q   <= join_sel;
      join_over_state_q <= join_over_state_d;
      join_over_fail_q  <= join_fail_i;
    end
  end

  // Semaphore of a pending request, read only while it is pending or has held grants
  always_ff @(posedge clk_i) begin
    pend_sem_q <= pend_sem_d;
  end

  // Held error grants. A count is added to only while its thread has a pending request and taken
  // from only while it has none, so the two never meet in one thread. An end leaves the count.
  // At most one thread adds and one takes in a cycle, so we form the two new values once, from
  // the counts read through the one-hot threads, and each thread only selects. The nonzero and
  // full flags are kept in flops of their own, because the request check and the channel's
  // ready read them early in the cycle, and they follow the add and the take in their own cycle.
  //
  // Both new counts are registered and written one cycle later, because as selects of every bit
  // of every count they needed buffer trees that did not fit. An add of the same thread in that
  // cycle uses the registered count in place of the stored one, with the choice made from a
  // compare of registered threads after both sums are formed. The flags need no read of
  // the count: each thread also keeps whether its count is one (the take that clears it) and
  // whether it is one below full (the add that fills it).
  logic         [HELD_W-1:0] held_q         [NUM_THREADS];
  thread_mask_t              held_nonzero_q;
  thread_mask_t              held_nonzero_d;
  thread_mask_t              held_full_q;
  thread_mask_t              held_full_d;
  thread_mask_t              held_one_q;
  thread_mask_t              held_one_d;
  thread_mask_t              held_near_q;
  thread_mask_t              held_near_d;
  thread_mask_t              held_one_now;
  thread_mask_t              held_near_now;
  thread_mask_t              held_sub_hot;
  thread_mask_t              held_add;
  thread_mask_t              held_sub;
  logic                      held_add_again;
  logic         [HELD_W-1:0] held_add_read;
  logic         [HELD_W-1:0] held_sub_read;
  logic         [HELD_W-1:0] held_add_sum;
  logic         [HELD_W-1:0] held_sub_sum;
  logic                      held_add_near;
  logic                      held_sub_one;

  logic                      write_valid_q;
  thread_t                   write_thread_q;
  logic         [HELD_W-1:0] write_count_q;
  logic                      write_near_q;
  thread_mask_t              write_hot;

  logic                      sub_valid_q;
  thread_t                   sub_thread_q;
  logic         [HELD_W-1:0] sub_read_q;
  logic                      sub_one_q;
  thread_mask_t              sub_hot;

  always_comb begin
    held_add_read = '0;
    held_sub_read = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      held_sub_hot[t] = owed_thread_i == thread_t'(t);
      write_hot[t] = write_valid_q && (write_thread_q == thread_t'(t));
      sub_hot[t] = sub_valid_q && (sub_thread_q == thread_t'(t));
      if (held_hot_i[t]) begin
        held_add_read |= held_q[t];
      end
      if (held_sub_hot[t]) begin
        held_sub_read |= held_q[t];
      end
    end
  end

  // New counts. Only the add needs the registered count, because the owed picker keeps its last
  // taken thread out of the next pick.
  assign held_add_again = write_valid_q && (write_thread_q == held_thread_i);

  always_comb begin
    if (held_add_again) begin
      held_add_sum  = write_count_q + HELD_W'(1);
      held_add_near = write_count_q == HELD_W'(HELD_MAX - 2);
    end else begin
      held_add_sum  = held_add_read + HELD_W'(1);
      held_add_near = held_add_read == HELD_W'(HELD_MAX - 2);
    end
  end

  assign held_sub_one = held_sub_read == HELD_W'(2);

  // Flags
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      held_add[t] = held_add_i && held_hot_i[t];
      held_sub[t] = held_live_i && held_sub_hot[t];
      held_one_now[t] = sub_hot[t] ? sub_one_q : held_one_q[t];
      held_near_now[t] = write_hot[t] ? write_near_q : held_near_q[t];
      held_nonzero_d[t] = held_add[t] || (held_nonzero_q[t] && !(held_sub[t] && held_one_now[t]));
      held_full_d[t] = held_add[t] ? held_near_now[t] : (held_full_q[t] && !held_sub[t]);
      held_one_d[t] = held_add[t] ? !held_nonzero_q[t] : held_one_now[t];
      held_near_d[t] = held_sub[t] ? held_full_q[t] : held_near_now[t];
    end
  end

  assign held_o       = held_nonzero_q;
  assign held_full_o  = held_full_q;

  // The take's count is registered as read and decremented at the write, which keeps the
  // decrement off the end of the 256-way read.
  assign held_sub_sum = sub_read_q - HELD_W'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q         <= '{default: '0};
      held_nonzero_q <= '0;
      held_full_q    <= '0;
      held_one_q     <= '0;
      held_near_q    <= '0;
      write_valid_q  <= 1'b0;
      write_thread_q <= '0;
      write_count_q  <= '0;
      write_near_q   <= 1'b0;
      sub_valid_q    <= 1'b0;
      sub_thread_q   <= '0;
      sub_read_q     <= '0;
      sub_one_q      <= 1'b0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (write_hot[t]) begin
          held_q[t] <= write_count_q;
        end else if (sub_hot[t]) begin
          held_q[t] <= held_sub_sum;
        end
      end
      held_nonzero_q <= held_nonzero_d;
      held_full_q    <= held_full_d;
      held_one_q     <= held_one_d;
      held_near_q    <= held_near_d;
      write_valid_q  <= held_add_i;
      write_thread_q <= held_thread_i;
      write_count_q  <= held_add_sum;
      write_near_q   <= held_add_near;
      sub_valid_q    <= held_live_i;
      sub_thread_q   <= owed_thread_i;
      sub_read_q     <= held_sub_read;
      sub_one_q      <= held_sub_one;
    end
  end

  `ADC_ASSERT(OneJoinSelect, $onehot0(join_sel))
  `ADC_ASSERT(OneRequestSelect, $onehot0(req_sel))
  `ADC_NEVER(RequestAndJoin, (req_sel & join_sel) != '0)
  `ADC_NEVER(HeldAddSub, (held_add & held_sub) != '0)
  `ADC_NEVER(HeldOverflow, (held_add & held_full_o) != '0)
  `ADC_NEVER(HeldUnderflow, (held_sub & ~held_o) != '0)
  `ADC_NEVER(HeldSubBeforeWrite, (held_sub & write_hot) != '0)
  `ADC_NEVER(HeldAddBeforeWrite, (held_add & sub_hot) != '0)
  `ADC_NEVER(HeldWritesMeet, (write_hot & sub_hot) != '0)
  `ADC_NEVER(HeldSubAgain, held_live_i && sub_valid_q && (sub_thread_q == owed_thread_i))
  `ADC_ASSERT(HeldAddThread, held_add_i |-> (held_hot_i == (NUM_THREADS'(1) << held_thread_i)))

`ifndef SYNTHESIS
  // Reference copy of the state with the outcomes written in their own cycle, as the overlay
  // stands for it
  pend_e        pend_ref_q    [NUM_THREADS];
  pend_e        pend_ref_d    [NUM_THREADS];
  thread_mask_t parity_ref_q;
  thread_mask_t parity_ref_d;
  thread_mask_t overlay_wrong;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      pend_ref_d[t]   = pend_d[t];
      parity_ref_d[t] = pend_parity_d[t];
      if (req_sel[t]) begin
        pend_ref_d[t] = req_sem_fail_i ? PEND_OWED : req_sem_held_i ? PEND_NONE
            : !req_may_join_i ? PEND_WAIT : linked_i[t] ? PEND_READY : PEND_QUEUED;
      end
      if (join_sel[t]) begin
        pend_ref_d[t]   = join_fail_i ? PEND_OWED : req_append_i ? PEND_READY : PEND_QUEUED;
        parity_ref_d[t] = pend_parity[t] || join_fail_i;
      end
      overlay_wrong[t] = (pend[t] != pend_ref_q[t]) || (pend_parity[t] != parity_ref_q[t]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_ref_q   <= '{default: PEND_NONE};
      parity_ref_q <= '0;
    end else begin
      pend_ref_q   <= pend_ref_d;
      parity_ref_q <= parity_ref_d;
    end
  end

  `ADC_NEVER(OverlayMatches, overlay_wrong != '0)
  `ADC_NEVER(OverlayHotTwice, (req_over_hot_q & join_over_hot_q) != '0)

  // The unlink's read against the overlaid state
  thread_mask_t queued_ref;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      queued_ref[t] = pend[t] == PEND_QUEUED;
    end
  end

  `ADC_ASSERT(ReadQueued, read_queued_o == ((read_hot_i & queued_ref) != '0))

  // Reference counts without a width limit, so that a wrap or a count below zero shows, and the
  // flags checked against them
  longint       held_ref_q [NUM_THREADS];
  thread_mask_t held_wrong;
  thread_mask_t held_many;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      held_wrong[t] = (held_ref_q[t] < 0) || (held_ref_q[t] > longint'(HELD_MAX))
          || ((write_hot[t] ? longint'(write_count_q) : sub_hot[t] ? longint'(held_sub_sum)
          : longint'(held_q[t])) != held_ref_q[t])
          || (held_nonzero_q[t] != (held_ref_q[t] != 0))
          || (held_full_q[t] != (held_ref_q[t] == longint'(HELD_MAX)))
          || (held_one_now[t] != (held_ref_q[t] == 1))
          || (held_near_now[t] != (held_ref_q[t] == longint'(HELD_MAX) - 1));
      held_many[t] = held_add[t] && (held_ref_q[t] >= longint'(ERR_GRANTS));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_ref_q <= '{default: 0};
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        held_ref_q[t] <= held_ref_q[t] + longint'(held_add[t]) - longint'(held_sub[t]);
      end
    end
  end

  `ADC_NEVER(HeldCountMatches, held_wrong != '0)
  `ADC_ASSERT(HeldAddOneHot, held_add_i |-> $onehot(held_hot_i))
  `ADC_COVER(HeldPastBuffer, held_many != '0)
`endif

  `ADC_COVER(OverlayFolded, (req_over_hot_q & req_free_i) != '0)
  `ADC_COVER(OverlayThenEnd, (req_over_hot_q & ending_i) != '0)
  `ADC_COVER(HeldFull, held_full_o != '0)
  `ADC_COVER(HeldAcrossEnd, (held_o & ending_i) != '0)

endmodule
