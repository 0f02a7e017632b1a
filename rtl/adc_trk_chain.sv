// Chain lookup of the release engine. For the commit that the candidate registers lead us to
// expect, we read its successor from the table and load the chain register with it when that
// commit happens and the successor's short query lets it follow at once. Every source reads
// its own successor through its one-hot copy, and the expected source picks one result last.
// The short query of the shared path's successor also serves the successor of an expired head
// (the pair) while an expiry is in the query stage.
module adc_trk_chain
  import adc_pkg::*;
  import adc_trk_pkg::*;
#(
    // Sources in the order shared path, chain, direct 0, direct 1, with one more bit for none
    localparam int unsigned SOURCES      = 4,
    // Groups of the shared path's query, each with its own copy of the key
    localparam int unsigned QUERY_GROUPS = (NUM_THREADS < 8) ? 1 : NUM_THREADS / 8
) (
    input logic        clk_i,
    input logic        rst_ni,
    input entry_t      table_i     [NUM_THREADS],
    input retag_view_t retag_next_i[NUM_THREADS],

    // Expected commit, the chain's read port, and the commit itself
    input  logic    [SOURCES:0] expected_i,
    input  logic                chain_try_i,
    output thread_t             chain_thread_o,
    output logic                successor_done_o,
    output logic                successor_quar_o,
    output logic                successor_collide_o,
    input  source_e             source_i,
    input  logic                pair_ok_i,
    input  hold_t               insert_written_i,

    // Candidate registers and their successor copies. Only some fields of the pick, its entry
    // and the shared-path register are read here.
    input logic         [1:0] pair_lookup_i       [QUERY_GROUPS],
    input thread_mask_t       expiry_onehot_i     [           2],
    /* verilator lint_off UNUSEDSIGNAL */
    input cand_t              pick_i,
    input entry_t             pick_entry_i,
    input slow_t              slow_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input thread_mask_t       slow_onehot_i,
    input thread_ref_t        slow_next_i,
    input thread_mask_t       slow_next_onehot_i,
    input successor_t         slow_successor_i,
    input chain_t             chain_i,
    input thread_mask_t       chain_onehot_i,
    input thread_ref_t        chain_next_i,
    input thread_mask_t       chain_next_onehot_i,
    input successor_t         chain_successor_i,
    input direct_t            direct_i            [           2],
    input thread_mask_t       direct_onehot_i     [           2],
    input thread_ref_t        direct_next_i       [           2],
    input thread_mask_t       direct_next_onehot_i[           2],
    input successor_t         direct_successor_i  [           2],

    // Next state of the chain register
    output chain_t       chain_o,
    output thread_mask_t chain_onehot_o,
    output thread_ref_t  chain_next_o,
    output thread_mask_t chain_next_onehot_o,
    output successor_t   chain_successor_o,

    // Expiry pair
    input  thread_t      expire_thread_i,
    input  logic         keep_front_i,
    input  thread_mask_t keep_onehot_i,
    output entry_t       pair_entry_o,
    output logic         pair_ready_o,
    output logic         pair_found_o,

    // Re-tags released in this cycle, for the assertions
    input thread_mask_t retag_clear_i
);

  `include "adc_assert.svh"

  localparam int unsigned NONE = SOURCES;

  // Sources side by side
  thread_ref_t  next_ref   [  SOURCES];
  successor_t   next_info  [  SOURCES];
  domain_t      own_domain [  SOURCES];
  thread_mask_t own_onehot [  SOURCES];
  logic         skip_own   [  SOURCES];
  thread_t      next_thread[SOURCES+1];
  thread_mask_t next_onehot[SOURCES+1];

  always_comb begin
    next_ref[0] = slow_next_i;
    next_ref[0].valid = slow_next_i.valid && !slow_i.pair_refused;
    next_ref[1] = chain_next_i;
    next_ref[2] = direct_next_i[0];
    next_ref[3] = direct_next_i[1];
    next_info[0] = slow_successor_i;
    next_info[1] = chain_successor_i;
    next_info[2] = direct_successor_i[0];
    next_info[3] = direct_successor_i[1];
    own_domain[0] = slow_i.cand.domain;
    own_domain[1] = chain_i.cand.domain;
    own_domain[2] = direct_i[0].cand.domain;
    own_domain[3] = direct_i[1].cand.domain;
    own_onehot[0] = slow_onehot_i;
    own_onehot[1] = chain_onehot_i;
    own_onehot[2] = direct_onehot_i[0];
    own_onehot[3] = direct_onehot_i[1];
    skip_own[0] = slow_i.cand.retag && !slow_i.older && !slow_i.cand.flush;
    skip_own[1] = 1'b1;
    skip_own[2] = direct_i[0].cand.retag && !direct_i[0].older;
    skip_own[3] = direct_i[1].cand.retag && !direct_i[1].older;
    next_onehot[0] = slow_next_onehot_i;
    next_onehot[1] = chain_next_onehot_i;
    next_onehot[2] = direct_next_onehot_i[0];
    next_onehot[3] = direct_next_onehot_i[1];
    for (int k = 0; k < SOURCES; k++) begin
      next_thread[k] = next_ref[k].thread;
    end
    next_thread[NONE] = '0;
    next_onehot[NONE] = thread_onehot('0);
  end

  // Successor entries. With no source the chain register reads thread 0, as it always has,
  // so that its contents do not depend on how the successor is read.
  // Only some fields of these entries are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t next_entry[SOURCES+1];
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int k = 0; k < SOURCES; k++) begin
      next_entry[k] = '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (next_onehot[k][t]) next_entry[k] = next_entry[k] | table_i[t];
      end
    end
    next_entry[NONE] = table_i[0];
  end

  // Next chain register of each source
  cand_t       chain_cand   [SOURCES+1];
  thread_ref_t chain_follow [SOURCES+1];
  successor_t  chain_view   [SOURCES+1];
  logic        chain_written[SOURCES+1];

  always_comb begin
    for (int k = 0; k <= SOURCES; k++) begin
      chain_cand[k] = cand_of(next_entry[k], next_thread[k]);
      chain_follow[k] = entry_next(next_entry[k]);
      chain_view[k] = {next_entry[k].succ_stamp, retag_next_i[next_entry[k].next]};
      chain_written[k] = insert_written_i.valid &&
          (insert_written_i.domain == next_entry[k].domain);
    end
  end

  // Successor checks of each source
  thread_mask_t done_mask;
  thread_mask_t quar_mask;
  thread_mask_t retag_mask;
  logic         next_done    [SOURCES];
  logic         next_quar    [SOURCES];
  logic         next_retag   [SOURCES];
  domain_t      next_target  [SOURCES];
  logic         next_away    [SOURCES];
  logic         next_unknown [SOURCES];
  domain_t      next_domain  [SOURCES];
  stamp_t       next_stamp   [SOURCES];
  logic         next_collide [SOURCES];
  logic         pick_record  [      2];
  logic         pick_context;

  // Reads of a shared-path candidate other than an expiry, from flops
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      pick_record[port] = pick_i.valid && !pick_i.expiry && (pick_i.flush || !pick_i.synth) &&
          (int'(pick_i.thread[THREAD_W-1]) == port);
    end
    pick_context = pick_i.valid && !pick_i.expiry && (pick_i.flush || pick_i.synth);
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      done_mask[t]  = table_i[t].linked && (table_i[t].state == THR_DONE);
      quar_mask[t]  = table_i[t].linked && (table_i[t].state == THR_QUAR);
      retag_mask[t] = table_i[t].linked && entry_pending(table_i[t]);
    end
    for (int k = 0; k < SOURCES; k++) begin
      next_done[k] = next_ref[k].valid && done_mask[next_ref[k].thread];
      next_quar[k] = next_ref[k].valid && quar_mask[next_ref[k].thread];
      next_retag[k] = next_ref[k].valid && next_info[k].view.retag;
      next_target[k] = next_info[k].view.target;
      next_unknown[k] = next_ref[k].valid &&
          (retag_mask[next_ref[k].thread] != next_info[k].view.retag);
      next_stamp[k] = next_info[k].stamp;
      next_domain[k] = next_retag[k] ? next_target[k] : own_domain[k];
      next_away[k] = next_retag[k] && (next_target[k] != own_domain[k]);
      next_collide[k] = (next_done[k] && pick_record[next_ref[k].thread[THREAD_W-1]]) ||
          (next_quar[k] && pick_context);
    end
  end

  // Short queries of the successors. No chain is looked up while an expiry is in the query
  // stage, so the query of the shared path's successor serves the expiry pair in that cycle.
  // The pair's stamp is registered in the cycle the pick takes the expiry, from the kept
  // thread at a retake and from the applied one otherwise, so that the query's inputs all
  // come from flops.
  localparam int unsigned GROUP_THREADS = NUM_THREADS / QUERY_GROUPS;

  stamp_t       pair_stamp_q;
  stamp_t       pair_stamp_d;
  stamp_t       keep_stamp;
  logic         pair_lookup;
  domain_t      slow_domain;
  stamp_t       slow_stamp;
  logic         slow_skip;
  thread_mask_t short_skip   [SOURCES];
  logic         short_pending[SOURCES];
  logic         short_older  [SOURCES];
  logic         short_stop   [SOURCES];

  always_comb begin
    keep_stamp = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (keep_onehot_i[t]) keep_stamp = keep_stamp | table_i[t].succ_stamp;
    end
    pair_stamp_d = keep_front_i ? keep_stamp : table_i[expire_thread_i].succ_stamp;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_stamp_q <= '0;
    end else begin
      pair_stamp_q <= pair_stamp_d;
    end
  end

  assign pair_lookup = pick_i.valid && pick_i.expiry;

  // A source's own re-tag is still pending in its commit cycle. We leave it out of that
  // source's query when it is released at once, because it has left before the chained
  // successor commits. The chain forms only when the expected source commits, so this is
  // exact. The expiry pair is not tied to that commit and skips nothing.
  always_comb begin
    for (int k = 0; k < SOURCES; k++) begin
      short_skip[k] = skip_own[k] ? own_onehot[k] : '0;
    end
    if (pair_lookup) short_skip[0] = '0;
  end

  // Key of the shared path. The successor's domain is taken on its re-tag flop alone. Without
  // a valid successor the chain does not try, and the pair has its own key, so the answer is
  // not read then.
  assign slow_domain = slow_successor_i.view.retag ? slow_successor_i.view.target : own_domain[0];
  assign slow_stamp  = next_stamp[0];
  assign slow_skip   = skip_own[0];

  // Query of the shared path and the pair. The key would otherwise go from one select to every
  // thread, through a buffer tree of some 500 loads. Every group of GROUP_THREADS threads
  // selects its own key instead, on its own two copies of the pair flag (one for the domain
  // and the skip, one for the stamp), and has its own query. With eight threads in a group,
  // a key bit drives about 16 gates.
  logic [QUERY_GROUPS-1:0] group_pending;
  logic [QUERY_GROUPS-1:0] group_older;

  for (genvar g = 0; g < int'(QUERY_GROUPS); g++) begin : g_group
    entry_t                      group_table  [GROUP_THREADS];
    domain_t                     group_domain;
    stamp_t                      group_stamp;
    logic    [GROUP_THREADS-1:0] group_skip;

    always_comb begin
      for (int i = 0; i < int'(GROUP_THREADS); i++) begin
        group_table[i] = table_i[g*GROUP_THREADS+i];
      end
    end

    assign group_domain = pair_lookup_i[g][1] ? pick_i.domain : slow_domain;
    assign group_stamp = pair_lookup_i[g][0] ? pair_stamp_q : slow_stamp;
    assign group_skip   = (slow_skip && !pair_lookup_i[g][1]) ?
        own_onehot[0][g*GROUP_THREADS+:GROUP_THREADS] : '0;

    adc_trk_qry #(
        .ENTRIES(GROUP_THREADS)
    ) u_qry (
        .table_i  (group_table),
        .domain_i (group_domain),
        .stamp_i  (group_stamp),
        .skip_i   (group_skip),
        .pending_o(group_pending[g]),
        .older_o  (group_older[g])
    );

    `ADC_ASSERT(GroupKey,
                {group_domain, group_stamp} == (pair_lookup ?
                {pick_i.domain, pair_stamp_q} : {slow_domain, slow_stamp}))
    `ADC_ASSERT(GroupSkip, group_skip == short_skip[0][g*GROUP_THREADS+:GROUP_THREADS])
  end

  assign short_pending[0] = |group_pending;
  assign short_older[0]   = |group_older;

  for (genvar k = 0; k < SOURCES; k++) begin : g_short_query
    if (k > 0) begin : g_chain
      adc_trk_qry u_qry (
          .table_i  (table_i),
          .domain_i (next_domain[k]),
          .stamp_i  (next_stamp[k]),
          .skip_i   (short_skip[k]),
          .pending_o(short_pending[k]),
          .older_o  (short_older[k])
      );
    end

    // A re-tag successor chains only when it would be released at once. For a re-tag into
    // its own domain the older linked packet is the predecessor committing now, so older is
    // not asked.
    assign short_stop[k] = short_pending[k] || (next_away[k] && short_older[k]) || next_unknown[k];
  end

  // Results of the expected source
  logic    chain_next_retag;
  domain_t chain_next_target;
  stamp_t  chain_next_stamp;
  logic    chain_pending;
  logic    chain_older;
  logic    chain_stop;
  logic    chain_found;

  always_comb begin
    successor_done_o    = 1'b0;
    successor_quar_o    = 1'b0;
    successor_collide_o = 1'b0;
    chain_next_retag    = 1'b0;
    chain_next_target   = '0;
    chain_next_stamp    = '0;
    chain_pending       = 1'b0;
    chain_older         = 1'b0;
    chain_stop          = 1'b0;
    for (int k = 0; k < SOURCES; k++) begin
      if (expected_i[k]) begin
        successor_done_o    = successor_done_o | next_done[k];
        successor_quar_o    = successor_quar_o | next_quar[k];
        successor_collide_o = successor_collide_o | next_collide[k];
        chain_next_retag    = chain_next_retag | next_retag[k];
        chain_next_target   = chain_next_target | next_target[k];
        chain_next_stamp    = chain_next_stamp | next_stamp[k];
        chain_pending       = chain_pending | short_pending[k];
        chain_older         = chain_older | short_older[k];
        chain_stop          = chain_stop | short_stop[k];
      end
    end
  end

  assign chain_found = chain_try_i && !chain_stop;

  // Expiry pair
  // Only some fields of this entry are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t pair_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  // The successor is read twice from the table, each time on its own copy of the pick's
  // one-hot thread, so that the ready check does not share the decode of the entry's read.
  // The ready check then takes one bit per thread.
  thread_ref_t pair_next[2];
  thread_mask_t ready_mask;

  always_comb begin
    for (int copy = 0; copy < 2; copy++) begin
      pair_next[copy] = '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (expiry_onehot_i[copy][t]) pair_next[copy] = pair_next[copy] | entry_next(table_i[t]);
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      ready_mask[t] = table_i[t].linked && (table_i[t].state == THR_DONE) && !table_i[t].retag;
    end
  end

  assign pair_entry   = table_i[pair_next[1].thread];
  assign pair_ready_o = pair_lookup && pair_next[0].valid && ready_mask[pair_next[0].thread];

  `ADC_ASSERT(PairReadyNext, pair_next[0] == entry_next(pick_entry_i))
  `ADC_ASSERT(PairEntryNext, pair_next[1] == entry_next(pick_entry_i))

  assign pair_found_o = pair_ready_o && !short_pending[0];
  assign pair_entry_o = pair_entry;

  // Next chain register, selected by the expected source last
  logic source_match;
  logic written;

  always_comb begin
    source_match = 1'b0;
    written = 1'b0;
    chain_o = '0;
    chain_onehot_o = '0;
    chain_next_o = '0;
    chain_successor_o = '0;
    chain_thread_o = '0;
    for (int k = 0; k <= SOURCES; k++) begin
      if (expected_i[k]) begin
        chain_o.cand      = chain_o.cand | chain_cand[k];
        chain_onehot_o    = chain_onehot_o | next_onehot[k];
        chain_next_o      = chain_next_o | chain_follow[k];
        chain_successor_o = chain_successor_o | chain_view[k];
        chain_thread_o    = chain_thread_o | next_thread[k];
        written           = written | chain_written[k];
      end
    end
    source_match = (expected_i[0] && (source_i == SRC_SLOW)) ||
        (expected_i[1] && (source_i == SRC_CHAIN)) ||
        (expected_i[2] && (source_i == SRC_DIRECT0)) ||
        (expected_i[3] && (source_i == SRC_DIRECT1));
    chain_o.cand.valid = chain_found && source_match &&
                         !((source_i == SRC_SLOW) && slow_i.pair && !pair_ok_i) && !written;
    chain_o.index = expected_i[1] ?
        ((32'(chain_i.index) > CHAIN_LIMIT) ? chain_i.index : chain_i.index + 1'b1) :
        CHAIN_INDEX_W'(1);
  end

  assign chain_next_onehot_o = thread_onehot(chain_next_o.thread);

  `ADC_ASSERT(ExpectedOneHot, $onehot(expected_i))
  `ADC_COVER(CoverChainFromDirect, chain_found && expected_i[2])
  `ADC_COVER(CoverChainFromSlow, chain_found && expected_i[0])

  // Next state of the chain register against a binary read of the table
`ifndef SYNTHESIS
  // Only some fields of this entry are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t chain_read_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  chain_t chain_read;

  assign chain_read_entry = table_i[chain_thread_o];

  always_comb begin
    chain_read = '0;
    chain_read.cand = cand_of(chain_read_entry, chain_thread_o);
    chain_read.cand.valid = chain_o.cand.valid;
    chain_read.index = chain_o.index;
  end
`endif

  `ADC_ASSERT(
      ChainReadBinary, (chain_o == chain_read) && (chain_next_o == entry_next(chain_read_entry
      )) && (chain_successor_o == {chain_read_entry.succ_stamp, retag_next_i[chain_read_entry.next]}) && (chain_onehot_o == thread_onehot(
      chain_thread_o)))

  // The successor's stamp, re-tag flag and target, taken per source, are those of the entry
  // that the chain reads.
  `ADC_ASSERT(ChainSuccessorStamp, chain_try_i |-> (chain_next_stamp == chain_o.cand.stamp))
  `ADC_ASSERT(ChainSuccessorRetag, chain_found |-> (chain_next_retag == chain_o.cand.retag))
  `ADC_ASSERT(
      ChainSuccessorTarget,
      (chain_try_i && chain_next_retag) |-> (chain_next_target == chain_o.cand.retag_domain))
  `ADC_ASSERT(
      PairSuccessorStamp,
      (pair_lookup && pick_entry_i.next_valid && pair_entry.linked) |-> (pick_entry_i.succ_stamp == pair_entry.stamp))
  `ADC_ASSERT(
      PairStamp,
      (pair_lookup && pick_entry_i.next_valid && (pair_entry.state == THR_DONE)) |-> (pair_stamp_q == pick_entry_i.succ_stamp))
  `ADC_NEVER(
      ChainAwayOlder,
      chain_o.cand.valid && chain_o.cand.retag && chain_older && (chain_o.cand.retag_domain != chain_o.cand.domain))
  `ADC_NEVER(ChainPending, chain_o.cand.valid && chain_pending)
  `ADC_NEVER(ChainAfterRefusedPair,
             chain_try_i && expected_i[0] && slow_i.cand.valid && slow_i.pair_refused)
  `ADC_COVER(CoverChainRetag, chain_found && chain_next_retag)
  `ADC_COVER(CoverPairRetagWaits,
             pair_lookup && pick_entry_i.next_valid && pair_entry.linked && entry_pending(
             pair_entry))

`ifndef SYNTHESIS
  domain_t expected_domain;

  always_comb begin
    expected_domain = '0;
    for (int k = 0; k < SOURCES; k++) begin
      if (expected_i[k]) expected_domain = expected_domain | own_domain[k];
    end
  end

  `ADC_COVER(CoverChainRetagAway,
             chain_found && chain_next_retag && (chain_next_target != expected_domain))

  // A younger pending re-tag into the successor's domain no longer stops the chain or the pair.
  thread_mask_t pending_mask;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      pending_mask[t] = entry_pending(table_i[t]);
    end
  end

  function automatic logic younger_pending(entry_t entries[NUM_THREADS], thread_mask_t pending,
                                           domain_t domain, stamp_t stamp);
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (pending[t] && (entries[t].retag_domain == domain) && stamp_older(
              stamp, entries[t].stamp
          )) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  logic chain_younger;
  logic pair_younger;

  assign chain_younger = younger_pending(
      table_i,
      pending_mask,
      chain_next_retag ? chain_next_target : expected_domain,
      chain_next_stamp
  );
  assign pair_younger = younger_pending(
      table_i, pending_mask, pick_i.domain, pick_entry_i.succ_stamp
  );

  `ADC_COVER(CoverChainPastYounger, chain_found && chain_younger)
  `ADC_COVER(CoverPairPastYounger, pair_found_o && pair_younger)

  // The groups of the shared path's query answer as one query over all threads would, with
  // the wrapped compare of the package.
  domain_t whole_domain;
  stamp_t  whole_stamp;
  logic    whole_pending;
  logic    whole_older;

  always_comb begin
    whole_domain  = pair_lookup ? pick_i.domain : slow_domain;
    whole_stamp   = pair_lookup ? pair_stamp_q : slow_stamp;
    whole_pending = 1'b0;
    whole_older   = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (stamp_older(table_i[t].stamp, whole_stamp)) begin
        whole_pending = whole_pending || (entry_pending(table_i[t]) && !short_skip[0][t] &&
                                          (table_i[t].retag_domain == whole_domain));
        whole_older = whole_older || (table_i[t].linked && !entry_pending(table_i[t]) &&
                                      (table_i[t].domain == whole_domain));
      end
    end
  end

  `ADC_ASSERT(GroupsPending, short_pending[0] == whole_pending)
  `ADC_ASSERT(GroupsOlder, short_older[0] == whole_older)

  // A re-tag left out of the chain's query leaves in the cycle the chain forms.
  thread_mask_t chain_skip;

  always_comb begin
    chain_skip = '0;
    for (int k = 0; k < SOURCES; k++) begin
      if (expected_i[k]) chain_skip = chain_skip | short_skip[k];
    end
  end

  `ADC_ASSERT(ChainSkipReleased, chain_o.cand.valid |-> ((chain_skip & ~retag_clear_i) == '0))
  `ADC_COVER(CoverChainSkip, chain_o.cand.valid && ((chain_skip & pending_mask) != '0))
`endif

endmodule
