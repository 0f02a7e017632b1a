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

  // Round-robin pick, with the pointer moved on every grant. Whether any request lies above
  // the pointer selects between two lowest-one searches for all threads and the pointer. We
  // give each group of threads its own copy of that select, because a single net would fan
  // out to every grant and pointer bit behind the prefix trees.
  localparam int unsigned PICK_GROUPS = 8;

  function automatic thread_mask_t prefix_or(thread_mask_t vec);
    thread_mask_t acc;
    acc = vec;
    for (int shift = 1; shift < int'(NUM_THREADS); shift = shift * 2) begin
      acc = acc | (acc << shift);
    end
    return acc;
  endfunction

  thread_mask_t above_q;
  thread_mask_t above_d;
  thread_mask_t masked_req;
  thread_mask_t masked_below;
  thread_mask_t plain_below;
  logic         any_pending;
  logic         any_masked;

  assign masked_req   = pending & above_q;
  assign masked_below = prefix_or(masked_req) << 1;
  assign plain_below  = prefix_or(pending) << 1;
  assign any_pending  = |pending;
  assign any_masked   = |masked_req;

  for (genvar g = 0; g < PICK_GROUPS; g++) begin : g_pick
    localparam int unsigned FIRST = g * NUM_THREADS / PICK_GROUPS;
    localparam int unsigned LAST = (g + 1) * NUM_THREADS / PICK_GROUPS;

    (* dont_touch = "true" *) logic masked_copy;

    assign masked_copy = |masked_req;

    for (genvar t = FIRST; t < LAST; t++) begin : g_thread
      logic masked_grant;
      logic plain_grant;

      assign masked_grant = masked_req[t] && !masked_below[t];
      assign plain_grant = pending[t] && !plain_below[t];
      assign grant[t] = masked_copy ? masked_grant : plain_grant;
      assign above_d[t] = any_pending ? (masked_copy ? masked_below[t] : plain_below[t]) :
          above_q[t];
    end

    `ADC_ASSERT(MaskedCopyKept, masked_copy == any_masked)
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '1;
    end else begin
      above_q <= above_d;
    end
  end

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
  `ADC_ASSERT(GrantOneHot, $onehot0(grant))
  `ADC_ASSERT(GrantWhenPending, any_pending == (grant != '0))

`ifndef SYNTHESIS
  // The shared arbiter, as the reference for the pick and its pointer
  thread_mask_t ref_grant;

  adc_rr_arb #(
      .N(NUM_THREADS)
  ) u_ref_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (pending),
      .accept_i(1'b1),
      .grant_o (ref_grant)
  );

  `ADC_ASSERT(GrantAsArbiter, grant == ref_grant)
  `ADC_ASSERT(PointerAsArbiter, above_q == u_ref_pick.above_q)
`endif

endmodule
