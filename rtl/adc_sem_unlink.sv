// Unlink stages of the semaphore unit
//
// A linked node whose thread is not queued belongs to a cancelled request. One such node per
// cycle is picked round-robin from registered candidates, its semaphore is read in the next
// cycle, and it is taken out of its queue in the cycle after, all from registered values.
module adc_sem_unlink
  import adc_pkg::*;
(
    input logic clk_i,
    // The assertion macros also sample the reset, in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input thread_mask_t linked_i,
    input sem_t         link_sem_i[NUM_THREADS],
    input thread_mask_t queued_i,

    // Append of this cycle
    input logic append_valid_i,
    input sem_t append_sem_i,

    // Unlink to the table
    output logic                        unlink_valid_o,
    output thread_t                     unlink_thread_o,
    output thread_mask_t                unlink_thread_hot_o,
    output sem_t                        unlink_sem_o,
    output logic         [NUM_SEMS-1:0] unlink_sem_hot_o
);

  `include "adc_assert.svh"

  thread_mask_t                unlink_cand_d;
  thread_mask_t                unlink_cand_q;
  thread_mask_t                unlink_req;
  logic                        unlink_pick_valid;
  thread_t                     unlink_pick;
  logic                        unlink_pick_valid_q;
  thread_t                     unlink_pick_q;
  logic                        unlink_valid_q;
  thread_t                     unlink_thread_q;
  thread_mask_t                unlink_thread_hot_q;
  sem_t                        unlink_sem_q;
  logic         [NUM_SEMS-1:0] unlink_sem_hot_q;

  // Nodes in flight are kept out of the candidates. The pick of the previous cycle is kept out
  // at the picker's input, because the pick comes too late to mask every registered candidate.
  always_comb begin
    unlink_cand_d = linked_i & ~queued_i;
    if (unlink_pick_valid_q) begin
      unlink_cand_d[unlink_pick_q] = 1'b0;
    end
    if (unlink_valid_q) begin
      unlink_cand_d[unlink_thread_q] = 1'b0;
    end
  end

  assign unlink_req = unlink_cand_q
      & ~(unlink_pick_valid_q ? (NUM_THREADS'(1) << unlink_pick_q) : '0);

  adc_sem_pick #(
      .N(NUM_THREADS)
  ) u_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (unlink_req),
      .data_i       ('{default: '0}),
      .taken_i      (unlink_pick_valid_q),
      .taken_index_i(unlink_pick_q),
      .valid_o      (unlink_pick_valid),
      .index_o      (unlink_pick),
      /* verilator lint_off PINCONNECTEMPTY */
      .data_o       ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unlink_cand_q       <= '0;
      unlink_pick_valid_q <= 1'b0;
      unlink_pick_q       <= '0;
      unlink_valid_q      <= 1'b0;
      unlink_thread_q     <= '0;
      unlink_thread_hot_q <= NUM_THREADS'(1);
      unlink_sem_q        <= '0;
      unlink_sem_hot_q    <= NUM_SEMS'(1);
    end else begin
      unlink_cand_q       <= unlink_cand_d;
      unlink_pick_valid_q <= unlink_pick_valid;
      unlink_pick_q       <= unlink_pick;
      unlink_valid_q      <= unlink_pick_valid_q;
      unlink_thread_q     <= unlink_pick_q;
      unlink_thread_hot_q <= NUM_THREADS'(1) << unlink_pick_q;
      unlink_sem_q        <= link_sem_i[unlink_pick_q];
      unlink_sem_hot_q    <= NUM_SEMS'(1) << link_sem_i[unlink_pick_q];
    end
  end

  // A node popped and queued again between the pick and the unlink is live, and is left alone.
  // The unlink also waits for an append to the same queue, so that the append never depends on
  // it. A node that keeps waiting is dropped at the head at the latest.
  assign unlink_valid_o = unlink_valid_q && !queued_i[unlink_thread_q]
      && !(append_valid_i && (append_sem_i == unlink_sem_q));
  assign unlink_thread_o = unlink_thread_q;
  assign unlink_thread_hot_o = unlink_thread_hot_q;
  assign unlink_sem_o = unlink_sem_q;
  assign unlink_sem_hot_o = unlink_sem_hot_q;

  `ADC_NEVER(PickInFlight,
             unlink_pick_valid && unlink_pick_valid_q && (unlink_pick == unlink_pick_q))

endmodule
