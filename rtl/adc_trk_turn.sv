// Turn engine of the order tracker. Each cycle it takes one thread that owes a turn step,
// round-robin, and in the next cycle hands the turn to that thread's successor if the
// thread is still listed with the same stamp, holds the turn and has passed.
module adc_trk_turn
  import adc_pkg::*;
  import adc_trk_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  entry_t       table_i[NUM_THREADS],
    output thread_mask_t taken_o,
    output thread_ref_t  set_o
);

  `include "adc_assert.svh"

  thread_mask_t pending;
  thread_mask_t grant;
  logic         step_valid_q;
  thread_mask_t step_hot_q;
  stamp_t       step_stamp_q;
  // Only some fields of this entry are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t       step_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      pending[t] = table_i[t].turn_pending;
    end
  end

  adc_rr_arb #(
      .N(NUM_THREADS)
  ) u_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (pending),
      .accept_i(1'b1),
      .grant_o (grant)
  );

  // The table clears the pending flag from the grant itself, without a decoder
  assign taken_o = grant;

  // The stamp is selected by the one-hot grant itself, not by its encoded index
  stamp_t taken_stamp;

  always_comb begin
    taken_stamp = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      taken_stamp = taken_stamp | (table_i[t].stamp & {STAMP_W{grant[t]}});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
      step_hot_q   <= '0;
      step_stamp_q <= '0;
    end else begin
      step_valid_q <= grant != '0;
      step_hot_q   <= grant;
      step_stamp_q <= taken_stamp;
    end
  end

  // The step reads its thread's entry through the registered grant, so no decoder of the
  // binary thread sits in front of the turn it sets.
  always_comb begin
    step_entry = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      step_entry = step_entry | (table_i[t] & {$bits(entry_t) {step_hot_q[t]}});
    end
  end

  assign set_o.valid = step_valid_q && step_entry.linked && (step_entry.stamp == step_stamp_q) &&
                       step_entry.turn && step_entry.passed && step_entry.next_valid &&
                       !step_entry.tail;
  assign set_o.thread = step_entry.next;

  `ADC_NEVER(TakenNotPending, (grant & ~pending) != '0)
  `ADC_ASSERT(StepOneHot, step_valid_q == $onehot(step_hot_q))

endmodule
