// Shared-path pick of the release engine. In every cycle the shared-path register takes a
// kept expiry, else an applied expiry, else the flush step's offer, else a round-robin pick of
// the releasable heads that no candidate register holds. Expiries that the shared path loses
// to an insertion or a hold, and applied expiries that find older ones kept, wait in a
// two-entry keep. A kept expiry and a mask candidate that lost the slot are both picked as
// the only request of the pick, so their candidate is read from the table when taken.
module adc_trk_pick
  import adc_pkg::*;
  import adc_trk_pkg::*;
#(
    localparam int unsigned PICK_GROUP  = (NUM_THREADS < 16) ? NUM_THREADS : 16,
    localparam int unsigned PICK_GROUPS = NUM_THREADS / PICK_GROUP
) (
    input logic         clk_i,
    input logic         rst_ni,
    input entry_t       table_i     [NUM_THREADS],
    input thread_mask_t releasable_i,

    // Threads held by the other candidate registers
    input logic               direct_valid_i [          2],
    input thread_t            direct_thread_i[          2],
    input thread_mask_t       direct_onehot_i[          2],
    input logic               chain_valid_i,
    input thread_t            chain_thread_i,
    input thread_mask_t       chain_onehot_i,
    // Only the thread, domain and pair fields of the shared-path commit register are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input slow_t              slow_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input thread_mask_t       slow_busy_i,
    input logic         [3:0] valid_copy_i   [PICK_GROUPS],

    // Expiry, flush and insertion of this cycle
    input thread_ref_t expire_i,
    input logic        expire_heads_next_i,
    input thread_ref_t flush_offer_i,
    input hold_t       insert_written_i,

    // Shared-path register and retry register, and their next state
    input  cand_t        pick_i,
    input  thread_mask_t pick_onehot_i,
    input  logic         retry_valid_i,
    input  thread_mask_t retry_onehot_i,
    input  logic         slow_lost_i,
    input  logic         expiry_lost_i,
    input  thread_mask_t slow_onehot_i,
    output cand_t        pick_o,
    output thread_mask_t pick_onehot_o,
    output logic         pick_retry_o,
    output logic         retry_valid_o,
    output thread_mask_t retry_onehot_o,

    // Domains of the expiries in the query stage and in the keep, for the hand-over to the
    // inserter
    output hold_t expiry_hold_o[3],

    // Oldest kept expiry, for the successor stamp of its retake
    output logic         keep_front_o,
    output thread_mask_t keep_onehot_o
);

  `include "adc_assert.svh"

  // Busy threads and requests
  thread_mask_t busy_mask;
  thread_mask_t pick_request;
  thread_mask_t pick_grant;
  logic         pick_any;
  logic         pick_take;
  logic         expiry_apply;
  logic         expiry_take;
  logic         flush_take;
  logic         retry_hold;
  logic         keep_take;
  cand_t        pick_cand;

  // Kept expiries, oldest in entry 0
  logic         keep_valid_q  [2];
  thread_mask_t keep_onehot_q [2];
  domain_t      keep_domain_q [2];
  logic         keep_valid_d  [2];
  thread_mask_t keep_onehot_d [2];
  domain_t      keep_domain_d [2];
  logic         keep_ok;
  logic         keep_written;
  logic         keep_overflow;

  // Domain of the expiry in the query stage, a copy of the shared-path register
  hold_t        query_hold_q;
  hold_t        query_hold_d;

  // A kept expiry or a retry is the only request of the pick
  logic         single_valid;
  thread_mask_t single_onehot;

  // Each group reads its own copy of the valid bits (direct 0, direct 1, chain, shared path).
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [3:0] valid;
      valid = valid_copy_i[t/PICK_GROUP];
      busy_mask[t] = (valid[0] && direct_onehot_i[0][t]) || (valid[1] && direct_onehot_i[1][t]) ||
          (valid[2] && chain_onehot_i[t]) || (valid[3] && pick_onehot_i[t]) || slow_busy_i[t];
    end
  end

  assign pick_request  = releasable_i & ~busy_mask;
  assign single_valid  = keep_valid_q[0] || retry_valid_i;
  assign single_onehot = keep_valid_q[0] ? keep_onehot_q[0] : retry_onehot_i;

  // Round-robin pick in groups of PICK_GROUP threads. Every group picks its own lowest request
  // and selects that candidate's fields, while the choice among the groups is still being
  // made. A group takes its requests above the pointer if it has any, and all of them
  // otherwise. The first group with a request above the pointer then holds the lowest such
  // request of the whole mask, and without one every group holds its plain lowest request, so
  // the choice is the same as that of adc_rr_arb. While a retry waits, the only request is
  // its thread, and the pointer stays. A kept expiry is picked the same way.
  typedef logic [PICK_GROUP-1:0] group_mask_t;
  typedef logic [PICK_GROUPS-1:0] group_set_t;

  function automatic group_mask_t lowest_in_group(group_mask_t vec);
    group_mask_t below;
    below = vec;
    for (int shift = 1; shift < int'(PICK_GROUP); shift = shift * 2) begin
      below = below | (below << shift);
    end
    return vec & ~(below << 1);
  endfunction

  function automatic group_set_t lowest_group(group_set_t vec);
    group_set_t below;
    below = vec;
    for (int shift = 1; shift < int'(PICK_GROUPS); shift = shift * 2) begin
      below = below | (below << shift);
    end
    return vec & ~(below << 1);
  endfunction

  function automatic group_mask_t above_in_group(group_mask_t vec);
    group_mask_t acc;
    acc = vec;
    for (int shift = 1; shift < int'(PICK_GROUP); shift = shift * 2) begin
      acc = acc | (acc << shift);
    end
    return acc << 1;
  endfunction

  function automatic group_set_t above_group(group_set_t vec);
    group_set_t acc;
    acc = vec;
    for (int shift = 1; shift < int'(PICK_GROUPS); shift = shift * 2) begin
      acc = acc | (acc << shift);
    end
    return acc << 1;
  endfunction

  // Pointer, moved past a normal pick. It is kept per group rather than per thread: the groups
  // wholly above the pointer, the group of the last normal pick, and the threads above it in
  // that group. The next value comes from the group requests and the requests within the
  // picked group, so that it needs no prefix over all threads, and its enable reaches
  // 2 x PICK_GROUPS + PICK_GROUP registers (48 at full size) rather than one per thread.
  group_set_t   above_group_q;
  group_set_t   above_group_d;
  group_set_t   at_group_q;
  group_set_t   at_group_d;
  group_mask_t  above_local_q;
  group_mask_t  above_local_d;
  thread_mask_t pick_above;
  logic         pick_move;

  always_comb begin
    for (int g = 0; g < PICK_GROUPS; g++) begin
      if (above_group_q[g]) begin
        pick_above[g*PICK_GROUP+:PICK_GROUP] = '1;
      end else if (at_group_q[g]) begin
        pick_above[g*PICK_GROUP+:PICK_GROUP] = above_local_q;
      end else begin
        pick_above[g*PICK_GROUP+:PICK_GROUP] = '0;
      end
    end
  end

  thread_mask_t masked_request;
  thread_mask_t single_request;
  thread_mask_t local_grant;
  thread_mask_t local_request_all;
  group_set_t   group_plain;
  group_set_t   group_masked;
  group_set_t   group_single;
  group_set_t   group_request;
  group_set_t   group_grant;
  group_set_t   group_written;
  logic         any_masked;
  cand_t        group_cand        [PICK_GROUPS];

  assign masked_request = pick_request & pick_above;
  assign single_request = pick_request & single_onehot;

  // Lowest request of each group
  always_comb begin
    for (int g = 0; g < PICK_GROUPS; g++) begin
      group_mask_t plain;
      group_mask_t masked;
      group_mask_t single;
      group_mask_t local_request;
      plain           = pick_request[g*PICK_GROUP+:PICK_GROUP];
      masked          = masked_request[g*PICK_GROUP+:PICK_GROUP];
      single          = single_request[g*PICK_GROUP+:PICK_GROUP];
      group_plain[g]  = plain != '0;
      group_masked[g] = masked != '0;
      group_single[g] = single != '0;
      if (single_valid) begin
        local_request = single;
      end else if (group_masked[g]) begin
        local_request = masked;
      end else begin
        local_request = plain;
      end
      local_request_all[g*PICK_GROUP+:PICK_GROUP] = local_request;
      local_grant[g*PICK_GROUP+:PICK_GROUP] = lowest_in_group(local_request);
    end
  end

  // An insertion written now drops a new shared-path candidate of its domain. For the pick,
  // every entry is compared with the written domain beforehand and the grant selects the
  // result, so that the compare does not wait for the picked domain.
  thread_mask_t written_mask;
  logic         pick_written;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      written_mask[t] = table_i[t].domain == insert_written_i.domain;
    end
  end

  // Candidate of each group
  always_comb begin
    for (int g = 0; g < PICK_GROUPS; g++) begin
      group_cand[g]    = '0;
      group_written[g] = 1'b0;
      for (int k = 0; k < PICK_GROUP; k++) begin
        thread_t t;
        t = thread_t'(g * PICK_GROUP + k);
        if (local_grant[t]) begin
          group_cand[g]    = group_cand[g] | cand_of(table_i[t], t);
          group_written[g] = group_written[g] | written_mask[t];
        end
      end
    end
  end

  // Choice among the groups. The lowest group is searched for each kind of request at once,
  // and any_masked only selects the result, so that the search does not wait for it.
  assign any_masked = group_masked != '0;
  assign group_request = single_valid ? group_single : (any_masked ? group_masked : group_plain);
  assign group_grant = single_valid ? lowest_group(
      group_single
  ) : (any_masked ? lowest_group(
      group_masked
  ) : lowest_group(
      group_plain
  ));
  // A masked request is also a plain one, so a normal pick need not wait for the choice
  // between the two.
  assign pick_any = single_valid ? (group_single != '0) : (group_plain != '0);

  always_comb begin
    pick_cand = '0;
    for (int g = 0; g < PICK_GROUPS; g++) begin
      if (group_grant[g]) pick_cand = pick_cand | group_cand[g];
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      pick_grant[t] = group_grant[t/PICK_GROUP] && local_grant[t];
    end
    pick_written = insert_written_i.valid && ((group_grant & group_written) != '0);
  end

  assign pick_move = !expire_i.valid && !keep_valid_q[0] && !flush_take && !retry_valid_i &&
      (group_plain != '0);

  always_comb begin
    above_group_d = above_group_q;
    at_group_d    = at_group_q;
    above_local_d = above_local_q;
    if (pick_move) begin
      above_group_d = any_masked ? above_group(group_masked) : above_group(group_plain);
      at_group_d    = group_grant;
      above_local_d = '0;
      for (int g = 0; g < PICK_GROUPS; g++) begin
        if (group_grant[g]) begin
          above_local_d = above_local_d |
              above_in_group(local_request_all[g*PICK_GROUP+:PICK_GROUP]);
        end
      end
    end
  end

  // Reset leaves every thread above the pointer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_group_q <= '1;
      at_group_q    <= '0;
      above_local_q <= '0;
    end else begin
      above_group_q <= above_group_d;
      at_group_q    <= at_group_d;
      above_local_q <= above_local_d;
    end
  end

  `ADC_ASSERT(PointerGroupOneHot, $onehot0(at_group_q) && ((at_group_q & above_group_q) == '0))
  `ADC_ASSERT(PickAnyMatchesGroups, pick_any == (group_request != '0))
  `ADC_ASSERT(PickGrantMatchesGroups, group_grant == lowest_group(group_request))
  `ADC_ASSERT(PickMoveMatchesTake, pick_move == (pick_take && !retry_valid_i))

`ifndef SYNTHESIS
  // The plain arbiter is kept in simulation as the reference of the grouped pick.
  thread_mask_t rr_grant;

  adc_rr_arb #(
      .N(NUM_THREADS)
  ) u_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (pick_request),
      .accept_i(pick_move),
      .grant_o (rr_grant)
  );

  `ADC_ASSERT(PickMatchesArbiter, pick_grant == (single_valid ? single_request : rr_grant))
  `ADC_ASSERT(PickPointerMatchesArbiter, pick_above == u_arb.above_q)
`endif

  // Kept expiry, then an applied expiry, then flush, then the pick of the mask
  function automatic logic written_into(hold_t written, domain_t domain);
    return written.valid && (written.domain == domain);
  endfunction

  // The flush step's thread is compared with the thread of every candidate register rather
  // than read from the busy mask, so that the flush does not wait for a 256-way read behind it.
  function automatic logic holds(logic valid, thread_t held, thread_t thread);
    return valid && (held == thread);
  endfunction

  logic flush_busy;

  assign flush_busy = holds(
      direct_valid_i[0], direct_thread_i[0], flush_offer_i.thread
  ) || holds(
      direct_valid_i[1], direct_thread_i[1], flush_offer_i.thread
  ) || holds(
      chain_valid_i, chain_thread_i, flush_offer_i.thread
  ) || holds(
      pick_i.valid, pick_i.thread, flush_offer_i.thread
  ) || holds(
      slow_i.cand.valid, slow_i.cand.thread, flush_offer_i.thread
  ) || holds(
      slow_i.cand.valid && slow_i.pair, slow_i.pair_thread, flush_offer_i.thread
  );

  `ADC_ASSERT(FlushBusyMatchesMask, flush_busy == busy_mask[flush_offer_i.thread])

  assign expiry_apply = expire_i.valid && (table_i[expire_i.thread].head || expire_heads_next_i);
  assign keep_take    = keep_valid_q[0];
  assign expiry_take  = expiry_apply && !keep_valid_q[0];
  // The shared path never waits, because its RAM read goes ahead of the chain.
  assign flush_take   = !expire_i.valid && !keep_valid_q[0] && flush_offer_i.valid && !flush_busy;
  assign pick_take    = !expire_i.valid && !keep_valid_q[0] && !flush_take && pick_any;

  // A kept expiry is taken again only while its thread is still an unparked finished head
  // that no candidate register holds, and is cleared otherwise. The written compare uses the
  // kept domain, so that the keep's next state does not wait for the pick's grant.
  assign keep_ok      = (pick_request & keep_onehot_q[0]) != '0;
  assign keep_written = written_into(insert_written_i, keep_domain_q[0]);

  // Candidate of an applied expiry
  cand_t        expiry_cand;
  thread_mask_t expiry_onehot;
  logic         expiry_written;

  always_comb begin
    expiry_cand        = cand_of(table_i[expire_i.thread], expire_i.thread);
    expiry_cand.synth  = 1'b1;
    expiry_cand.retag  = 1'b0;
    expiry_cand.expiry = 1'b1;
    expiry_onehot      = thread_onehot(expire_i.thread);
  end

  assign expiry_written = written_into(insert_written_i, table_i[expire_i.thread].domain);

  always_comb begin
    pick_o       = pick_i;
    pick_o.valid = 1'b0;
    pick_retry_o = 1'b0;
    if (keep_take) begin
      pick_o        = pick_cand;
      pick_o.synth  = 1'b1;
      pick_o.retag  = 1'b0;
      pick_o.expiry = 1'b1;
      pick_o.valid  = keep_ok && !keep_written;
    end else if (expiry_take) begin
      pick_o       = expiry_cand;
      pick_o.valid = !expiry_written;
    end else if (flush_take) begin
      pick_o       = cand_of(table_i[flush_offer_i.thread], flush_offer_i.thread);
      pick_o.synth = table_i[flush_offer_i.thread].state != THR_DONE;
      pick_o.retag = 1'b0;
      pick_o.flush = 1'b1;
      if (written_into(insert_written_i, table_i[flush_offer_i.thread].domain)) begin
        pick_o.valid = 1'b0;
      end
    end else if (pick_take) begin
      pick_o       = pick_cand;
      pick_retry_o = retry_valid_i;
      if (pick_written) pick_o.valid = 1'b0;
    end
  end

  // Retry of a mask candidate that could commit and lost the slot. It is picked in the next
  // cycle without an expiry or a flush step, or cleared then if its thread is not releasable.
  // It also waits while an expiry is kept.
  // A loss while a retry waits can only come from a full skid, and is not kept.
  assign retry_hold = retry_valid_i && (expire_i.valid || keep_valid_q[0] || flush_take);
  assign retry_valid_o = slow_lost_i || retry_hold;
  assign retry_onehot_o = retry_valid_i ? retry_onehot_i : slow_onehot_i;

  // The shared-path thread is also kept one-hot for the busy mask and its table lookup, so
  // that neither waits for a decoder of the binary thread.
  always_comb begin
    pick_onehot_o = pick_onehot_i;
    if (keep_take) begin
      pick_onehot_o = keep_onehot_q[0];
    end else if (expiry_take) begin
      pick_onehot_o = expiry_onehot;
    end else if (flush_take) begin
      pick_onehot_o = '0;
      pick_onehot_o[flush_offer_i.thread] = 1'b1;
    end else if (pick_take) begin
      pick_onehot_o = pick_grant;
    end
  end

  // Keep. An expiry lost at commit (its domain held by the inserter or the skid full), in the
  // query stage or at its pick (an insertion written into its domain) is kept, so that it
  // commits with its pair once the hold has gone instead of waiting for the mask. An applied
  // expiry that finds an older one kept waits behind it. Entry 0 stays while an insertion is
  // written into its domain, and leaves once taken or cleared. The others move up in the
  // order below, and one that finds both entries full goes to the mask.
  //
  // The applied expiry comes last in that order, so the first four offers are placed on their
  // own and the applied expiry then takes the first entry they left free. Its one-hot thread
  // is formed from every thread's own table entry rather than from the entry read through the
  // binary thread, so that the 256-way read does not come ahead of the wide entry select.
  logic         early_valid    [2];
  thread_mask_t early_onehot   [2];
  domain_t      early_domain   [2];
  logic         early_overflow;
  logic         expiry_keep;
  logic         expiry_place   [2];

  always_comb begin
    logic         offer_valid [4];
    thread_mask_t offer_onehot[4];
    domain_t      offer_domain[4];
    offer_valid[0] = keep_valid_q[0] && keep_written;
    offer_onehot[0] = keep_onehot_q[0];
    offer_domain[0] = keep_domain_q[0];
    offer_valid[1] = keep_valid_q[1];
    offer_onehot[1] = keep_onehot_q[1];
    offer_domain[1] = keep_domain_q[1];
    offer_valid[2] = expiry_lost_i;
    offer_onehot[2] = slow_onehot_i;
    offer_domain[2] = slow_i.cand.domain;
    offer_valid[3] = pick_i.valid && pick_i.expiry && written_into(insert_written_i, pick_i.domain);
    offer_onehot[3] = pick_onehot_i;
    offer_domain[3] = pick_i.domain;

    early_valid = '{default: 1'b0};
    early_onehot = '{default: '0};
    early_domain = '{default: '0};
    early_overflow = 1'b0;
    for (int k = 0; k < 4; k++) begin
      if (offer_valid[k]) begin
        if (!early_valid[0]) begin
          early_valid[0]  = 1'b1;
          early_onehot[0] = offer_onehot[k];
          early_domain[0] = offer_domain[k];
        end else if (!early_valid[1]) begin
          early_valid[1]  = 1'b1;
          early_onehot[1] = offer_onehot[k];
          early_domain[1] = offer_domain[k];
        end else begin
          early_overflow = 1'b1;
        end
      end
    end
  end

  // Applied expiry that is kept, per thread. Whether its thread becomes head in this cycle
  // comes from the commit's slot choice, which is late, so it enters after the reduction and
  // reaches the wide select through one gate.
  thread_mask_t expiry_keep_head;
  thread_mask_t expiry_keep_any;
  logic         expiry_keep_next [2];

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      expiry_keep_any[t] = expiry_onehot[t] &&
          (keep_valid_q[0] || (insert_written_i.valid && written_mask[t]));
      expiry_keep_head[t] = expiry_keep_any[t] && table_i[t].head;
    end
  end

  assign expiry_keep = expire_i.valid &&
      ((expiry_keep_head != '0) || (expire_heads_next_i && (expiry_keep_any != '0)));
  assign expiry_place[0] = expire_i.valid && !early_valid[0];
  assign expiry_place[1] = expire_i.valid && early_valid[0] && !early_valid[1];

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      expiry_keep_next[k] = expiry_place[k] && expire_heads_next_i;
      keep_onehot_d[k] = early_onehot[k] | (expiry_place[k] ? expiry_keep_head : '0) |
          (expiry_keep_next[k] ? expiry_keep_any : '0);
      keep_domain_d[k] = (expiry_keep && expiry_place[k]) ? expiry_cand.domain : early_domain[k];
    end
    keep_valid_d[0] = early_valid[0] || expiry_keep;
    keep_valid_d[1] = early_valid[1] || (expiry_keep && early_valid[0]);
    keep_overflow   = early_overflow || (expiry_keep && early_valid[1]);
  end

  `ADC_ASSERT(KeepExpiryMatchesRead,
              expiry_keep == (expiry_apply && (keep_valid_q[0] || expiry_written)))
  `ADC_ASSERT(KeepExpiryOneHot, expiry_keep |-> (expiry_keep_any == expiry_onehot))

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_valid_q  <= '{default: 1'b0};
      keep_onehot_q <= '{default: '0};
      keep_domain_q <= '{default: '0};
    end else begin
      keep_valid_q  <= keep_valid_d;
      keep_onehot_q <= keep_onehot_d;
      keep_domain_q <= keep_domain_d;
    end
  end

  // The query-stage copy is loaded for every applied or kept expiry, whether its pick is
  // dropped or not, so that its valid bit does not wait for the pick. A dropped one is kept and
  // refuses the same hand-overs from the keep.
  always_comb begin
    query_hold_d.valid  = keep_valid_q[0] || expire_i.valid;
    query_hold_d.domain = keep_valid_q[0] ? keep_domain_q[0] : expiry_cand.domain;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_hold_q <= '0;
    end else begin
      query_hold_q <= query_hold_d;
    end
  end

  always_comb begin
    expiry_hold_o[0] = query_hold_q;
    for (int k = 0; k < 2; k++) begin
      expiry_hold_o[k+1].valid  = keep_valid_q[k];
      expiry_hold_o[k+1].domain = keep_domain_q[k];
    end
  end

  assign keep_front_o  = keep_valid_q[0];
  assign keep_onehot_o = keep_onehot_q[0];

  `ADC_ASSERT(
      QueryHoldCoversExpiry,
      (pick_i.valid && pick_i.expiry) |-> (query_hold_q.valid && (query_hold_q.domain == pick_i.domain)))

  `ADC_ASSERT(KeepInOrder, keep_valid_q[1] |-> keep_valid_q[0])
  `ADC_ASSERT(KeepOneHot, keep_valid_q[0] |-> $onehot(keep_onehot_q[0]))
  `ADC_ASSERT(KeepDomain, (keep_take && keep_ok) |-> (pick_cand.domain == keep_domain_q[0]))
  `ADC_NEVER(KeepBusy0, keep_valid_q[0] && ((busy_mask & keep_onehot_q[0]) != '0))
  `ADC_NEVER(KeepBusy1, keep_valid_q[1] && ((busy_mask & keep_onehot_q[1]) != '0))

`ifndef SYNTHESIS
  // A retaken expiry commits with the successor that the table holds in its commit cycle.
  logic [1:0] retake_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retake_q <= '0;
    end else begin
      retake_q <= {retake_q[0], keep_take && pick_o.valid};
    end
  end

  `ADC_ASSERT(
      RetakePairCurrent,
      (retake_q[1] && slow_i.cand.valid && slow_i.pair) |-> (table_i[slow_i.cand.thread].next_valid && (table_i[slow_i.cand.thread].next == slow_i.pair_thread)))
`endif

  `ADC_COVER(CoverRetryPick, pick_take && retry_valid_i)
  `ADC_COVER(CoverKeepTaken, keep_take && keep_ok)
  `ADC_COVER(CoverKeepAheadOfExpiry, keep_take && expiry_apply)
  `ADC_COVER(CoverKeepTwo, keep_valid_q[1])
  `ADC_COVER(CoverKeepOverflow, keep_overflow)

endmodule
