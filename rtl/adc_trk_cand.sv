// Candidate registers of the release engine. Each register keeps a one-hot copy of its thread
// and a copy of its thread's successor, in binary and one-hot, with the successor's stamp and
// re-tag. The direct registers are loaded here from the completion ports, and the other
// registers take the next state that adc_trk_rel, adc_trk_chain and adc_trk_pick compute.
// Assertions check the copies against the thread table. The busy vector of the shared-path
// commit register and the per-group copies of the valid bits, which the pick reads, are kept
// here too.
module adc_trk_cand
  import adc_pkg::*;
  import adc_trk_pkg::*;
#(
    // One valid copy per group of the pick (PICK_GROUP threads)
    localparam int unsigned BUSY_GROUPS  = (NUM_THREADS < 16) ? 1 : NUM_THREADS / 16,
    // Two copies of the expiry flag per group of the pair query
    localparam int unsigned QUERY_GROUPS = (NUM_THREADS < 8) ? 1 : NUM_THREADS / 8
) (
    input logic   clk_i,
    input logic   rst_ni,
    input entry_t table_i[NUM_THREADS],

    // Direct registers
    input  cmp_event_t                      cmp_i               [          2],
    input  logic         [PORT_THREADS-1:0] cmp_onehot_i        [          2],
    input  outcome_t                        cmp_outcome_i       [          2],
    input  domain_t                         cmp_domain_i        [          2],
    input  stamp_t                          cmp_query_stamp_i   [          2],
    input  retag_view_t                     retag_next_i        [NUM_THREADS],
    input  logic                            cmp_pending_i       [          2],
    input  logic                            cmp_older_i         [          2],
    input  logic                            direct_leave_i      [          2],
    input  logic                            direct_join_i       [          2],
    output direct_t                         direct_o            [          2],
    output thread_mask_t                    direct_onehot_o     [          2],
    output thread_ref_t                     direct_next_o       [          2],
    output thread_mask_t                    direct_next_onehot_o[          2],
    output successor_t                      direct_successor_o  [          2],

    // Shared path, pick and commit registers
    input  cand_t              pick_i,
    input  thread_mask_t       pick_onehot_i,
    input  logic               pick_retry_i,
    output cand_t              pick_o,
    output thread_mask_t       pick_onehot_o,
    output logic               pick_retry_o,
    output logic         [1:0] pair_lookup_o     [QUERY_GROUPS],
    output thread_mask_t       expiry_onehot_o   [           2],
    input  slow_t              slow_i,
    input  thread_mask_t       slow_onehot_i,
    input  thread_mask_t       pair_onehot_i,
    input  thread_ref_t        slow_next_i,
    input  thread_mask_t       slow_next_onehot_i,
    input  successor_t         slow_successor_i,
    output slow_t              slow_o,
    output thread_mask_t       slow_onehot_o,
    output thread_mask_t       pair_onehot_o,
    output thread_ref_t        slow_next_o,
    output thread_mask_t       slow_next_onehot_o,
    output successor_t         slow_successor_o,
    output thread_mask_t       slow_busy_o,

    // Retry of a lost mask candidate
    input  logic         retry_valid_i,
    input  thread_mask_t retry_onehot_i,
    output logic         retry_valid_o,
    output logic         retry_wait_o,
    output thread_mask_t retry_onehot_o,

    // Chain register
    input  chain_t       chain_i,
    input  thread_mask_t chain_onehot_i,
    input  thread_ref_t  chain_next_i,
    input  thread_mask_t chain_next_onehot_i,
    input  successor_t   chain_successor_i,
    output chain_t       chain_o,
    output thread_mask_t chain_onehot_o,
    output thread_ref_t  chain_next_o,
    output thread_mask_t chain_next_onehot_o,
    output successor_t   chain_successor_o,

    // Valid bits per thread group of the pick: direct 0, direct 1, chain, shared path
    output logic [3:0] valid_copy_o[BUSY_GROUPS]
);

  `include "adc_assert.svh"

  // Registers
  direct_t      direct_q            [2];
  direct_t      direct_d            [2];
  thread_mask_t direct_onehot_q     [2];
  thread_mask_t direct_onehot_d     [2];
  thread_ref_t  direct_next_q       [2];
  thread_ref_t  direct_next_d       [2];
  thread_mask_t direct_next_onehot_q[2];
  thread_mask_t direct_next_onehot_d[2];
  successor_t   direct_successor_q  [2];
  successor_t   direct_successor_d  [2];
  cand_t        pick_q;
  thread_mask_t pick_onehot_q;
  logic         pick_retry_q;
  slow_t        slow_q;
  thread_mask_t slow_onehot_q;
  thread_mask_t pair_onehot_q;
  thread_ref_t  slow_next_q;
  thread_mask_t slow_next_onehot_q;
  successor_t   slow_successor_q;
  thread_mask_t slow_busy_q;
  thread_mask_t slow_busy_d;
  logic         retry_valid_q;
  thread_mask_t retry_onehot_q;
  chain_t       chain_q;
  thread_mask_t chain_onehot_q;
  thread_ref_t  chain_next_q;
  thread_mask_t chain_next_onehot_q;
  successor_t   chain_successor_q;

  // Successor of each direct candidate and its stamp, selected by its one-hot copy
  thread_ref_t  direct_follow       [2];
  stamp_t       direct_follow_stamp [2];

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      direct_follow[port] = '0;
      direct_follow_stamp[port] = '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (direct_onehot_q[port][t]) begin
          direct_follow[port] = direct_follow[port] | entry_next(table_i[t]);
          direct_follow_stamp[port] = direct_follow_stamp[port] | table_i[t].succ_stamp;
        end
      end
    end
  end

  // Entry of each completing thread, read through the port's one-hot copy of its thread. The
  // copy is only good for a thread of its own port, which every accepted completion is.
  thread_ref_t  load_next       [2];
  stamp_t       load_stamp      [2];
  class_e       load_cls        [2];
  thread_mask_t load_next_onehot[2];
  thread_mask_t load_onehot     [2];

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      load_next[port]  = '0;
      load_stamp[port] = '0;
      load_cls[port]   = class_e'('0);
      for (int j = 0; j < PORT_THREADS; j++) begin
        if (cmp_onehot_i[port][j]) begin
          load_next[port]  = load_next[port] | entry_next(table_i[port*PORT_THREADS+j]);
          load_stamp[port] = load_stamp[port] | table_i[port*PORT_THREADS+j].succ_stamp;
          load_cls[port]   = class_e'(load_cls[port] | table_i[port*PORT_THREADS+j].cls);
        end
      end
      load_next_onehot[port] = thread_onehot(load_next[port].thread);
      load_onehot[port] = thread_mask_t'(cmp_onehot_i[port]) << (port * PORT_THREADS);
    end
  end

  // Re-tag of the loaded successor
  // We read the table's own re-tag through the successor's decode and apply the completions
  // of this cycle last, as retag_next_i does per thread, so that the accepts and the compare
  // with the completing threads run beside the read instead of ahead of it.
  retag_view_t table_view[NUM_THREADS];
  retag_view_t load_view[2];

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      table_view[t].retag  = entry_pending(table_i[t]);
      table_view[t].target = table_i[t].retag_domain;
    end
    for (int port = 0; port < 2; port++) begin
      load_view[port] = '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (load_next_onehot[port][t]) begin
          load_view[port] = load_view[port] | table_view[t];
        end
      end
      for (int other = 0; other < 2; other++) begin
        if (cmp_i[other].accept && (cmp_i[other].thread == load_next[port].thread)) begin
          load_view[port].retag  = cmp_i[other].retag;
          load_view[port].target = cmp_i[other].retag_domain;
        end
      end
    end
  end

  // Direct loads. A re-tag behind an older pending re-tag into its target is sent to the
  // inserter like one behind an older packet there, so that its old domain does not wait.
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      thread_t thread;
      direct_d[port] = direct_q[port];
      direct_onehot_d[port] = direct_onehot_q[port];
      direct_next_d[port] = direct_follow[port];
      direct_next_onehot_d[port] = thread_onehot(direct_follow[port].thread);
      direct_successor_d[port] = {
        direct_follow_stamp[port], retag_next_i[direct_follow[port].thread]
      };
      if (direct_leave_i[port]) begin
        direct_d[port].cand.valid = 1'b0;
      end
      thread = cmp_i[port].thread;
      if (!direct_d[port].cand.valid && cmp_i[port].accept && direct_join_i[port]) begin
        direct_d[port].cand.valid        = 1'b1;
        direct_d[port].cand.thread       = thread;
        direct_d[port].cand.domain       = cmp_domain_i[port];
        direct_d[port].cand.stamp        = cmp_query_stamp_i[port];
        direct_d[port].cand.cls          = load_cls[port];
        direct_d[port].cand.retag        = cmp_i[port].retag;
        direct_d[port].cand.retag_domain = cmp_i[port].retag_domain;
        direct_d[port].cand.synth        = 1'b0;
        direct_d[port].cand.flush        = 1'b0;
        direct_d[port].cand.expiry       = 1'b0;
        direct_d[port].blocked           = cmp_pending_i[port] && !cmp_i[port].retag;
        direct_d[port].older             = cmp_older_i[port] || cmp_pending_i[port];
        direct_d[port].outcome           = cmp_outcome_i[port];
        direct_next_d[port]              = load_next[port];
        direct_next_onehot_d[port]       = load_next_onehot[port];
        direct_successor_d[port]         = {load_stamp[port], load_view[port]};
        direct_onehot_d[port]            = load_onehot[port];
      end
    end
  end

  // Threads of the shared-path commit register and its pair, decoded from the next state. The
  // pick reads this vector, so that it does not wait for the fan-out of the register's valid.
  // The pair's bit waits for the pair query. Its enable enters at the upper half of the
  // decode, so that it drives a few dozen gates rather than one per thread.
  localparam int unsigned LOW_W = THREAD_W / 2;
  localparam int unsigned HIGH_W = THREAD_W - LOW_W;

  function automatic thread_mask_t onehot_if(logic enable, thread_t thread);
    logic         [2**HIGH_W-1:0] high;
    logic         [ 2**LOW_W-1:0] low;
    thread_mask_t                 onehot;
    for (int h = 0; h < 2 ** HIGH_W; h++) begin
      high[h] = enable && (thread[THREAD_W-1:LOW_W] == HIGH_W'(h));
    end
    for (int l = 0; l < 2 ** LOW_W; l++) begin
      low[l] = thread[LOW_W-1:0] == LOW_W'(l);
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      onehot[t] = high[t/(2**LOW_W)] && low[t%(2**LOW_W)];
    end
    return onehot;
  endfunction

  always_comb begin
    slow_busy_d = '0;
    if (slow_i.cand.valid) slow_busy_d = slow_onehot_i;
    slow_busy_d = slow_busy_d | onehot_if(slow_i.cand.valid && slow_i.pair, slow_i.pair_thread);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int port = 0; port < 2; port++) begin
        direct_q[port]             <= '0;
        direct_onehot_q[port]      <= '0;
        direct_next_q[port]        <= '0;
        direct_next_onehot_q[port] <= thread_onehot('0);
        direct_successor_q[port]   <= '0;
      end
      pick_q              <= '0;
      pick_onehot_q       <= '0;
      pick_retry_q        <= 1'b0;
      slow_q              <= '0;
      slow_onehot_q       <= '0;
      pair_onehot_q       <= '0;
      slow_next_q         <= '0;
      slow_next_onehot_q  <= thread_onehot('0);
      slow_successor_q    <= '0;
      slow_busy_q         <= '0;
      retry_valid_q       <= 1'b0;
      retry_onehot_q      <= '0;
      chain_q             <= '0;
      chain_onehot_q      <= '0;
      chain_next_q        <= '0;
      chain_next_onehot_q <= thread_onehot('0);
      chain_successor_q   <= '0;
    end else begin
      direct_q             <= direct_d;
      direct_onehot_q      <= direct_onehot_d;
      direct_next_q        <= direct_next_d;
      direct_next_onehot_q <= direct_next_onehot_d;
      direct_successor_q   <= direct_successor_d;
      pick_q               <= pick_i;
      pick_onehot_q        <= pick_onehot_i;
      pick_retry_q         <= pick_retry_i;
      slow_q               <= slow_i;
      slow_onehot_q        <= slow_onehot_i;
      pair_onehot_q        <= pair_onehot_i;
      slow_next_q          <= slow_next_i;
      slow_next_onehot_q   <= slow_next_onehot_i;
      slow_successor_q     <= slow_successor_i;
      slow_busy_q          <= slow_busy_d;
      retry_valid_q        <= retry_valid_i;
      retry_onehot_q       <= retry_onehot_i;
      chain_q              <= chain_i;
      chain_onehot_q       <= chain_onehot_i;
      chain_next_q         <= chain_next_i;
      chain_next_onehot_q  <= chain_next_onehot_i;
      chain_successor_q    <= chain_successor_i;
    end
  end

  // The busy mask would otherwise take each valid bit to all threads, with a buffer tree in
  // front of the pick. Every group of the pick gets its own copy instead, and dont_touch keeps
  // synthesis from merging the copies back into one register. The copies read one kept net,
  // because synthesis would otherwise try to build each copy's next-state logic anew.
  (* keep *) logic [3:0] valid_d;

  assign valid_d = {
    pick_i.valid, chain_i.cand.valid, direct_d[1].cand.valid, direct_d[0].cand.valid
  };

  for (genvar g = 0; g < int'(BUSY_GROUPS); g++) begin : g_valid_copy
    (* dont_touch = "true" *)
    logic [3:0] valid_copy_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_copy_q <= '0;
      end else begin
        valid_copy_q <= valid_d;
      end
    end

    assign valid_copy_o[g] = valid_copy_q;

    `ADC_ASSERT(ValidCopy,
                valid_copy_q == {
                pick_q.valid, chain_q.cand.valid, direct_q[1].cand.valid, direct_q[0].cand.valid})
  end

  // The expected commit reads the retry flag early, and every group of the pair query selects
  // its domain and its stamp on the expiry flag of the pick register. Both get copies of their
  // own, kept apart under dont_touch.
  (* keep *) logic pair_lookup_d;

  assign pair_lookup_d = pick_i.valid && pick_i.expiry;

  (* dont_touch = "true" *) logic retry_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_wait_q <= 1'b0;
    end else begin
      retry_wait_q <= retry_valid_i;
    end
  end

  assign retry_wait_o = retry_wait_q;

  `ADC_ASSERT(RetryWaitCopy, retry_wait_q == retry_valid_q)

  for (genvar g = 0; g < int'(QUERY_GROUPS); g++) begin : g_pair_lookup
    (* dont_touch = "true" *)
    logic [1:0] pair_lookup_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pair_lookup_q <= '0;
      end else begin
        pair_lookup_q <= {2{pair_lookup_d}};
      end
    end

    assign pair_lookup_o[g] = pair_lookup_q;

    `ADC_ASSERT(PairLookupCopy, pair_lookup_q == {2{pick_q.valid && pick_q.expiry}})
  end

  // The expiry pair reads the expired head's successor, and then the successor's entry, with
  // the pick's one-hot thread. Where the pick register's own copy drives the whole read of the
  // pick's entry, these two copies drive only the successor's read, one for the pair's ready
  // check and one for the entry it hands on.
  for (genvar copy = 0; copy < 2; copy++) begin : g_expiry_onehot
    (* dont_touch = "true" *)
    thread_mask_t expiry_onehot_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        expiry_onehot_q <= '0;
      end else begin
        expiry_onehot_q <= pick_onehot_i;
      end
    end

    assign expiry_onehot_o[copy] = expiry_onehot_q;

    `ADC_ASSERT(ExpiryOneHotCopy, expiry_onehot_q == pick_onehot_q)
  end

  assign direct_o             = direct_q;
  assign direct_onehot_o      = direct_onehot_q;
  assign direct_next_o        = direct_next_q;
  assign direct_next_onehot_o = direct_next_onehot_q;
  assign direct_successor_o   = direct_successor_q;
  assign pick_o               = pick_q;
  assign pick_onehot_o        = pick_onehot_q;
  assign pick_retry_o         = pick_retry_q;
  assign slow_o               = slow_q;
  assign slow_onehot_o        = slow_onehot_q;
  assign pair_onehot_o        = pair_onehot_q;
  assign slow_next_o          = slow_next_q;
  assign slow_next_onehot_o   = slow_next_onehot_q;
  assign slow_successor_o     = slow_successor_q;
  assign slow_busy_o          = slow_busy_q;
  assign retry_valid_o        = retry_valid_q;
  assign retry_onehot_o       = retry_onehot_q;
  assign chain_o              = chain_q;
  assign chain_onehot_o       = chain_onehot_q;
  assign chain_next_o         = chain_next_q;
  assign chain_next_onehot_o  = chain_next_onehot_q;
  assign chain_successor_o    = chain_successor_q;

  // A successor copy that says valid must match the table, and one that says none may only
  // miss a successor that is still running, which the chain would not take. The entries are
  // passed in, so that the assertions read them sampled.
  // Only some fields of these entries are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic next_current(thread_ref_t next, entry_t entry, entry_t successor);
    if (next.valid) begin
      return entry.next_valid && (entry.next == next.thread);
    end
    return !entry.next_valid || (successor.state == THR_RUNNING);
  endfunction

  // The stamp and re-tag copies belong to the successor copy. The shared path leaves the
  // re-tag unknown after a pair, so only a stated re-tag is checked there. After a refused
  // pair the shared path's copy is stale and unused.
  function automatic logic successor_current(thread_ref_t next, successor_t successor,
                                             entry_t entry, entry_t next_entry, logic exact);
    if (!next.valid) return 1'b1;
    if (entry.succ_stamp != successor.stamp) return 1'b0;
    if (successor.view.retag) begin
      return entry_pending(next_entry) && (successor.view.target == next_entry.retag_domain);
    end
    return !exact || !entry_pending(next_entry);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  thread_t      slow_last;
  thread_mask_t slow_busy_check;

  assign slow_last = slow_q.pair ? slow_q.pair_thread : slow_q.cand.thread;

  always_comb begin
    slow_busy_check = '0;
    if (slow_q.cand.valid) slow_busy_check = slow_onehot_q;
    if (slow_q.cand.valid && slow_q.pair) slow_busy_check = slow_busy_check | pair_onehot_q;
  end

  `ADC_ASSERT(DirectNext0Current, direct_q[0].cand.valid |-> next_current(
                                  direct_next_q[0], table_i[direct_q[0].cand.thread],
                                  table_i[table_i[direct_q[0].cand.thread].next]))
  `ADC_ASSERT(DirectNext1Current, direct_q[1].cand.valid |-> next_current(
                                  direct_next_q[1], table_i[direct_q[1].cand.thread],
                                  table_i[table_i[direct_q[1].cand.thread].next]))
  `ADC_ASSERT(ChainNextCurrent, chain_q.cand.valid |-> next_current(
                                chain_next_q, table_i[chain_q.cand.thread],
                                table_i[table_i[chain_q.cand.thread].next]))
  `ADC_ASSERT(SlowNextCurrent, slow_q.cand.valid |-> next_current(
                               slow_next_q, table_i[slow_last], table_i[table_i[slow_last].next]))
  `ADC_ASSERT(DirectSuccessor0Current, direct_q[0].cand.valid |-> successor_current(
                                       direct_next_q[0], direct_successor_q[0],
                                       table_i[direct_q[0].cand.thread],
                                       table_i[direct_next_q[0].thread], 1'b1))
  `ADC_ASSERT(DirectSuccessor1Current, direct_q[1].cand.valid |-> successor_current(
                                       direct_next_q[1], direct_successor_q[1],
                                       table_i[direct_q[1].cand.thread],
                                       table_i[direct_next_q[1].thread], 1'b1))
  `ADC_ASSERT(ChainSuccessorCurrent, chain_q.cand.valid |-> successor_current(
                                     chain_next_q, chain_successor_q, table_i[chain_q.cand.thread],
                                     table_i[chain_next_q.thread], 1'b1))
  `ADC_ASSERT(SlowSuccessorCurrent,
              (slow_q.cand.valid && !slow_q.pair_refused) |-> successor_current(
              slow_next_q, slow_successor_q, table_i[slow_last], table_i[slow_next_q.thread],
              !slow_q.pair))
  `ADC_ASSERT(OneHotThread, pick_q.valid |-> (pick_onehot_q == thread_onehot(pick_q.thread)))
  `ADC_ASSERT(OneHotDirect0, direct_q[0].cand.valid |-> (direct_onehot_q[0] == thread_onehot(
                             direct_q[0].cand.thread)))
  `ADC_ASSERT(OneHotDirect1, direct_q[1].cand.valid |-> (direct_onehot_q[1] == thread_onehot(
                             direct_q[1].cand.thread)))
  `ADC_ASSERT(OneHotChain, chain_q.cand.valid |-> (chain_onehot_q == thread_onehot(
                           chain_q.cand.thread)))
  `ADC_ASSERT(OneHotSlow, slow_q.cand.valid |-> (slow_onehot_q == thread_onehot(slow_q.cand.thread
                          )))
  `ADC_ASSERT(OneHotPair, (slow_q.cand.valid && slow_q.pair) |-> (pair_onehot_q == thread_onehot(
                          slow_q.pair_thread)))
  `ADC_ASSERT(RetryOneHot, retry_valid_q |-> $onehot(retry_onehot_q))

`ifndef SYNTHESIS
  // The loads read through the ports' one-hot copies as through the binary thread
  for (genvar port = 0; port < 2; port++) begin : g_load_check
    thread_t thread;

    assign thread = cmp_i[port].thread;

    `ADC_ASSERT(LoadOneHot, cmp_i[port].accept |-> (load_onehot[port] == thread_onehot(thread)))
    `ADC_ASSERT(LoadNext, cmp_i[port].accept |-> (load_next[port] == entry_next(table_i[thread])))
    `ADC_ASSERT(LoadClass, cmp_i[port].accept |-> (load_cls[port] == table_i[thread].cls))
    `ADC_ASSERT(LoadSuccessor,
                cmp_i[port].accept |-> ({load_stamp[port], load_view[port]} == {
                table_i[thread].succ_stamp, retag_next_i[table_i[thread].next]}))
  end
`endif

  // The successor copies are reset to the decode of thread 0, so that they match their binary
  // threads in every cycle and the chain's read of a register that holds no successor stays
  // what it was.
  `ADC_ASSERT(OneHotDirectNext0, direct_next_onehot_q[0] == thread_onehot(direct_next_q[0].thread))
  `ADC_ASSERT(OneHotDirectNext1, direct_next_onehot_q[1] == thread_onehot(direct_next_q[1].thread))
  `ADC_ASSERT(OneHotSlowNext, slow_next_onehot_q == thread_onehot(slow_next_q.thread))
  `ADC_ASSERT(OneHotChainNext, chain_next_onehot_q == thread_onehot(chain_next_q.thread))
  `ADC_ASSERT(SlowBusyCopy, slow_busy_q == slow_busy_check)

endmodule
