// Unlink stages of the semaphore unit
//
// A linked node whose thread is not queued belongs to a cancelled request. One such node per
// cycle is picked round-robin from registered candidates, its semaphore is read in the next
// cycle, and it is taken out of its queue in the cycle after, all from registered values. Whether
// the node is still linked to that semaphore at the unlink is found in the read cycle too.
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

    // Whether the thread of the unlink is queued, read through unlink_thread_hot_o
    input logic unlink_queued_i,

    // Pop and parity reset of this cycle
    input logic    pop_valid_i,
    input thread_t pop_head_i,
    input logic    clear_valid_i,
    input sem_t    clear_sem_i,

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
  logic                        unlink_pick_valid;
  thread_t                     unlink_pick;
  logic                        unlink_pick_valid_q;
  thread_t                     unlink_pick_q;
  logic                        unlink_valid_q;
  thread_t                     unlink_thread_q;
  thread_mask_t                unlink_thread_hot_q;
  sem_t                        unlink_sem_q;
  logic         [NUM_SEMS-1:0] unlink_sem_hot_q;
  sem_t                        read_sem;
  logic                        read_stays;
  logic                        unlink_linked_q;

  // Nodes in flight are kept out of the candidates. The picker keeps its pick of the previous
  // cycle out itself, because the pick comes too late to mask every registered candidate.
  always_comb begin
    unlink_cand_d = linked_i & ~queued_i;
    if (unlink_pick_valid_q) begin
      unlink_cand_d[unlink_pick_q] = 1'b0;
    end
    if (unlink_valid_q) begin
      unlink_cand_d[unlink_thread_q] = 1'b0;
    end
  end

  adc_sem_pick #(
      .N(NUM_THREADS)
  ) u_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (unlink_cand_q),
      .data_i       ('{default: '0}),
      .taken_i      (unlink_pick_valid_q),
      .taken_index_i(unlink_pick_q),
      .valid_o      (unlink_pick_valid),
      .index_o      (unlink_pick),
      /* verilator lint_off PINCONNECTEMPTY */
      .data_o       (),
      .last_hot_o   ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // A node linked in the read cycle keeps its semaphore, because only an unlinked node is
  // appended, and it is still linked in the next cycle unless it is popped or its entry reset now.
  // The unlink of this cycle is never for it, since a node in flight is not picked again. A node
  // not linked now may be appended now, but its thread is then queued at the unlink.
  assign read_sem = link_sem_i[unlink_pick_q];
  assign read_stays = linked_i[unlink_pick_q] && !(pop_valid_i && (pop_head_i == unlink_pick_q))
      && !(clear_valid_i && (clear_sem_i == read_sem));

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
      unlink_linked_q     <= 1'b0;
    end else begin
      unlink_cand_q       <= unlink_cand_d;
      unlink_pick_valid_q <= unlink_pick_valid;
      unlink_pick_q       <= unlink_pick;
      unlink_valid_q      <= unlink_pick_valid_q;
      unlink_thread_q     <= unlink_pick_q;
      unlink_thread_hot_q <= NUM_THREADS'(1) << unlink_pick_q;
      unlink_sem_q        <= read_sem;
      unlink_sem_hot_q    <= NUM_SEMS'(1) << read_sem;
      unlink_linked_q     <= read_stays;
    end
  end

  // A node popped and queued again between the pick and the unlink is live, and is left alone.
  // Its pending state is read by the thread state through the one-hot copy of the thread.
  // The unlink also waits for an append to the same queue, so that the append never depends on
  // it. A node that keeps waiting is dropped at the head at the latest.
  assign unlink_valid_o = unlink_valid_q && unlink_linked_q
      && !unlink_queued_i
      && !(append_valid_i && (append_sem_i == unlink_sem_q));
  assign unlink_thread_o = unlink_thread_q;
  assign unlink_thread_hot_o = unlink_thread_hot_q;
  assign unlink_sem_o = unlink_sem_q;
  assign unlink_sem_hot_o = unlink_sem_hot_q;

`ifndef SYNTHESIS
  // The node as the table holds it at the unlink
  logic unlink_node_now;

  assign unlink_node_now = linked_i[unlink_thread_q]
      && (link_sem_i[unlink_thread_q] == unlink_sem_q);
`endif

  `ADC_NEVER(PickInFlight,
             unlink_pick_valid && unlink_pick_valid_q && (unlink_pick == unlink_pick_q))
  `ADC_NEVER(ReadInFlight,
             unlink_pick_valid_q && unlink_valid_q && (unlink_pick_q == unlink_thread_q))
  `ADC_ASSERT(
      UnlinkNodeKnown,
      (unlink_valid_q && !queued_i[unlink_thread_q]) |-> (unlink_linked_q == unlink_node_now))
  `ADC_ASSERT(UnlinkQueuedRead, unlink_queued_i == queued_i[unlink_thread_q])
  `ADC_ASSERT(UnlinkThreadHot,
              unlink_valid_q |-> (unlink_thread_hot_q == (NUM_THREADS'(1) << unlink_thread_q)))
  `ADC_ASSERT(UnlinkSemHot, unlink_sem_hot_q == (NUM_SEMS'(1) << unlink_sem_q))

endmodule
