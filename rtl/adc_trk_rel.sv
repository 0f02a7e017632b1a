// Release engine of the order tracker. Candidates come from the completion ports (direct),
// from the successor of the last commit (chain), and through one shared path from an
// expiry, the flush or a round-robin pick of the releasable mask. Every candidate has its
// query answered and its RAM data read in the cycle before it commits. One slot commits
// per cycle, and an expired head takes its finished successor along in the same slot.
module adc_trk_rel
  import adc_pkg::*;
  import adc_trk_pkg::*;
#(
    parameter  build_e      BUILD = BUILD_INGRESS,
    localparam int unsigned REC_W = record_width(BUILD)
) (
    input logic   clk_i,
    input logic   rst_ni,
    input entry_t table_i[NUM_THREADS],

    // Direct candidates from the completion ports
    input cmp_event_t cmp_i             [2],
    input outcome_t   cmp_outcome_i     [2],
    input domain_t    cmp_domain_i      [2],
    input domain_t    cmp_query_domain_i[2],
    input stamp_t     cmp_query_stamp_i [2],

    // Expiry applied in this cycle
    input thread_ref_t expire_i,

    // Flush
    input  thread_ref_t flush_offer_i,
    input  hold_t       hold_flush_i,
    output thread_ref_t flush_done_o,
    output thread_ref_t flush_next_o,
    output flush_req_t  flush_req_o,

    // Re-tag inserter
    input  hold_t   hold_insert_i,
    input  logic    insert_ready_i,
    input  hold_t   insert_written_i,
    output logic    insert_start_o,
    output thread_t insert_thread_o,
    output domain_t insert_domain_o,
    output stamp_t  insert_stamp_o,

    // RAM read ports
    output logic                         record_re_o    [2],
    output logic     [PORT_THREAD_W-1:0] record_raddr_o [2],
    input  logic     [        REC_W-1:0] record_rdata_i [2],
    input  logic                         record_perr_i  [2],
    output logic                         context_re_o,
    output thread_t                      context_raddr_o,
    input  context_t                     context_rdata_i,
    input  logic                         context_perr_i,

    // Thread table updates
    output unlink_t      unlink_o[2],
    output thread_ref_t  head_o,
    output thread_ref_t  revoke_o,
    output thread_ref_t  retire_o[2],
    output thread_mask_t park_o,
    output logic         unpark_o,

    // Releases to the enqueue arbiter
    output logic     [1:0] rel_valid_o,
    input  logic           rel_ready_i,
    output release_t       rel_o      [2],

    output logic        retag_count_o,
    output thread_end_t revoke_end_o,
    output err_event_t  err_o
);

  `include "adc_assert.svh"

  localparam int unsigned INDEX_W = $clog2(CHAIN_LIMIT + 2);

  typedef enum logic [2:0] {
    SRC_NONE,
    SRC_SLOW,
    SRC_CHAIN,
    SRC_DIRECT0,
    SRC_DIRECT1
  } source_e;

  typedef struct packed {
    logic    valid;
    thread_t thread;
    domain_t domain;
    stamp_t  stamp;
    class_e  cls;
    logic    retag;
    domain_t retag_domain;
    logic    synth;
    logic    flush;
    logic    expiry;
  } cand_t;

  typedef struct packed {
    cand_t    cand;
    logic     blocked;
    logic     older;
    outcome_t outcome;
  } direct_t;

  typedef struct packed {
    cand_t   cand;
    logic    blocked;
    logic    older;
    logic    pair;
    thread_t pair_thread;
    class_e  pair_cls;
  } slow_t;

  typedef struct packed {
    cand_t              cand;
    logic [INDEX_W-1:0] index;
  } chain_t;

  function automatic cand_t cand_of(entry_t entry, thread_t thread);
    cand_t cand;
    cand.valid        = 1'b1;
    cand.thread       = thread;
    cand.domain       = entry.domain;
    cand.stamp        = entry.stamp;
    cand.cls          = entry.cls;
    cand.retag        = entry_pending(entry);
    cand.retag_domain = entry.retag_domain;
    cand.synth        = entry.state == THR_QUAR;
    cand.flush        = 1'b0;
    cand.expiry       = 1'b0;
    return cand;
  endfunction

  function automatic logic held(hold_t insert_hold, hold_t flush_hold, domain_t domain);
    return (insert_hold.valid && (insert_hold.domain == domain)) ||
           (flush_hold.valid && (flush_hold.domain == domain));
  endfunction

  function automatic release_t drop_release(handle_t handle, length_t length, rec_status_e status,
                                            class_e cls);
    release_t release_entry;
    release_entry        = '0;
    release_entry.handle = handle;
    release_entry.length = length;
    release_entry.status = status;
    release_entry.cls    = cls;
    release_entry.copies = NCOPIES_W'(1);
    return release_entry;
  endfunction

  function automatic release_t outcome_release(outcome_t outcome, class_e cls);
    release_t release_entry;
    release_entry.queues = outcome.queues;
    release_entry.copies = outcome.copies;
    release_entry.status = outcome.status;
    release_entry.cls    = cls;
    release_entry.length = outcome.length;
    release_entry.handle = outcome.handle;
    if (outcome.status != REC_ENQUEUE) begin
      release_entry.queues = '0;
      release_entry.copies = NCOPIES_W'(1);
    end
    return release_entry;
  endfunction

  // Registers
  direct_t            direct_q     [2];
  direct_t            direct_d     [2];
  cand_t              a_q;
  cand_t              a_d;
  slow_t              c_q;
  slow_t              c_d;
  chain_t             chain_q;
  chain_t             chain_d;
  logic               slow_first_q;
  logic               unpark_q;
  logic         [1:0] skid_valid_q;
  release_t           skid_rel_q   [2];
  thread_t            skid_thread_q[2];
  thread_end_t        revoke_end_q;

  // Masks of the table
  thread_mask_t       releasable;
  thread_mask_t       pending_mask;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      releasable[t]   = entry_finished(table_i[t]) && table_i[t].head && !table_i[t].parked;
      pending_mask[t] = entry_pending(table_i[t]);
    end
  end

  // Queries of the direct candidates and of the shared path
  logic direct_pending[2];
  logic direct_older  [2];
  logic slow_pending;
  logic slow_older;

  for (genvar port = 0; port < 2; port++) begin : g_direct_query
    adc_trk_qry u_qry (
        .table_i  (table_i),
        .domain_i (cmp_query_domain_i[port]),
        .stamp_i  (cmp_query_stamp_i[port]),
        .pending_o(direct_pending[port]),
        .older_o  (direct_older[port])
    );
  end

  adc_trk_qry u_slow_qry (
      .table_i  (table_i),
      .domain_i (a_q.retag ? a_q.retag_domain : a_q.domain),
      .stamp_i  (a_q.stamp),
      .pending_o(slow_pending),
      .older_o  (slow_older)
  );

  // Commit eligibility
  logic    direct_ok      [2];
  logic    direct_to_ins  [2];
  logic    chain_ok;
  logic    chain_bad;
  logic    c_ok;
  logic    c_bad;
  logic    c_to_ins;
  logic    pair_ok;
  logic    skid_busy;
  logic    others_waiting;
  logic    chain_go;
  source_e source;

  assign skid_busy = skid_valid_q != 2'b00;

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      // Only some fields of this entry are read here.
      /* verilator lint_off UNUSEDSIGNAL */
      cand_t cand;
      /* verilator lint_on UNUSEDSIGNAL */
      cand = direct_q[port].cand;
      direct_to_ins[port] = cand.retag && direct_q[port].older;
      direct_ok[port] = cand.valid && !direct_q[port].blocked &&
          !held(hold_insert_i, hold_flush_i, cand.domain) &&
          !(cand.retag && held(hold_insert_i, hold_flush_i, cand.retag_domain)) &&
          (!direct_to_ins[port] || insert_ready_i);
    end
  end

  assign chain_bad = !chain_q.cand.synth && record_perr_i[chain_q.cand.thread[THREAD_W-1]];
  assign chain_ok = chain_q.cand.valid && !held(
      hold_insert_i, hold_flush_i, chain_q.cand.domain
  ) && !chain_bad;

  assign c_to_ins = c_q.cand.retag && c_q.older && !c_q.cand.flush;
  assign c_bad = !c_q.cand.synth && !c_q.cand.flush && record_perr_i[c_q.cand.thread[THREAD_W-1]];
  assign c_ok = c_q.cand.valid && !c_q.blocked && !c_bad && (c_q.cand.flush || !held(
      hold_insert_i, hold_flush_i, c_q.cand.domain
  )) && !(c_q.cand.retag && !c_q.cand.flush && held(
      hold_insert_i, hold_flush_i, c_q.cand.retag_domain
  )) && (!c_to_ins || insert_ready_i);
  assign pair_ok = c_q.pair && !record_perr_i[c_q.pair_thread[THREAD_W-1]];

  // Chain limit, only when another candidate could take the slot
  assign others_waiting = direct_ok[0] || direct_ok[1] || (c_ok && !c_q.cand.expiry);
  assign chain_go = chain_ok && ((32'(chain_q.index) <= CHAIN_LIMIT) || !others_waiting);

  always_comb begin
    source = SRC_NONE;
    if (skid_busy) begin
      source = SRC_NONE;
    end else if (c_ok && c_q.cand.expiry) begin
      source = SRC_SLOW;
    end else if (chain_go) begin
      source = SRC_CHAIN;
    end else if (c_ok && slow_first_q) begin
      source = SRC_SLOW;
    end else if (direct_ok[0]) begin
      source = SRC_DIRECT0;
    end else if (direct_ok[1]) begin
      source = SRC_DIRECT1;
    end else if (c_ok) begin
      source = SRC_SLOW;
    end
  end

  // Winner of the slot
  // Only some fields of this entry are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  cand_t    win;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     win_older;
  logic     fire;
  logic     to_ins;
  logic     rel_fire  [2];
  release_t rel_data  [2];

  always_comb begin
    win       = '0;
    win_older = 1'b0;
    unique case (source)
      SRC_SLOW: begin
        win       = c_q.cand;
        win_older = c_q.older;
      end
      SRC_CHAIN: win = chain_q.cand;
      SRC_DIRECT0: begin
        win       = direct_q[0].cand;
        win_older = direct_q[0].older;
      end
      SRC_DIRECT1: begin
        win       = direct_q[1].cand;
        win_older = direct_q[1].older;
      end
      default:   ;
    endcase
  end

  assign fire        = source != SRC_NONE;
  assign to_ins      = fire && win.retag && win_older && !win.flush;
  assign rel_fire[0] = fire && !to_ins;
  assign rel_fire[1] = fire && (source == SRC_SLOW) && c_q.cand.expiry && pair_ok;

  // Release contents
  always_comb begin
    outcome_t record_win;
    outcome_t record_pair;
    rec_status_e synth_status;
    record_win   = outcome_unpack(BUILD, OUTCOME_W'(record_rdata_i[win.thread[THREAD_W-1]]));
    record_pair  = outcome_unpack(BUILD, OUTCOME_W'(record_rdata_i[c_q.pair_thread[THREAD_W-1]]));
    synth_status = context_perr_i ? REC_DROP_FLUSH : REC_DROP_TIMEOUT;
    rel_data[0]  = outcome_release(record_win, win.cls);
    rel_data[1]  = outcome_release(record_pair, c_q.pair_cls);
    unique case (source)
      SRC_DIRECT0: rel_data[0] = outcome_release(direct_q[0].outcome, win.cls);
      SRC_DIRECT1: rel_data[0] = outcome_release(direct_q[1].outcome, win.cls);
      default: begin
        if (win.flush) begin
          if (!win.synth && !record_perr_i[win.thread[THREAD_W-1]]) begin
            rel_data[0] =
                drop_release(record_win.handle, record_win.length, REC_DROP_FLUSH, win.cls);
          end else begin
            rel_data[0] = drop_release(context_rdata_i.handle, context_rdata_i.length,
                                       REC_DROP_FLUSH, win.cls);
          end
        end else if (win.synth) begin
          rel_data[0] =
              drop_release(context_rdata_i.handle, context_rdata_i.length, synth_status, win.cls);
        end
      end
    endcase
  end

  // Successor of each possible last thread, looked up from flops in parallel
  thread_ref_t next_of_slow;
  thread_ref_t next_of_chain;
  thread_ref_t next_of_direct[2];
  thread_ref_t next_after;

  always_comb begin
    thread_t slow_last;
    slow_last = pair_ok ? c_q.pair_thread : c_q.cand.thread;
    next_of_slow.valid = table_i[slow_last].next_valid;
    next_of_slow.thread = table_i[slow_last].next;
    next_of_chain.valid = table_i[chain_q.cand.thread].next_valid;
    next_of_chain.thread = table_i[chain_q.cand.thread].next;
    for (int port = 0; port < 2; port++) begin
      next_of_direct[port].valid  = table_i[direct_q[port].cand.thread].next_valid;
      next_of_direct[port].thread = table_i[direct_q[port].cand.thread].next;
    end
    unique case (source)
      SRC_SLOW: next_after = next_of_slow;
      SRC_CHAIN: next_after = next_of_chain;
      SRC_DIRECT0: next_after = next_of_direct[0];
      SRC_DIRECT1: next_after = next_of_direct[1];
      default: next_after = '0;
    endcase
  end

  // Table updates of the commit
  always_comb begin
    unlink_o[0].valid      = fire;
    unlink_o[0].thread     = win.thread;
    unlink_o[0].keep_retag = to_ins;
    unlink_o[1].valid      = rel_fire[1];
    unlink_o[1].thread     = c_q.pair_thread;
    unlink_o[1].keep_retag = 1'b0;
    head_o.valid           = fire && next_after.valid;
    head_o.thread          = next_after.thread;
    revoke_o.valid         = fire && win.flush && (table_i[win.thread].state == THR_RUNNING);
    revoke_o.thread        = win.thread;
  end

  assign flush_done_o.valid = fire && win.flush;
  assign flush_done_o.thread = win.thread;
  assign flush_next_o = head_o;

  assign insert_start_o = to_ins;
  assign insert_thread_o = win.thread;
  assign insert_domain_o = win.retag_domain;
  assign insert_stamp_o = win.stamp;

  assign retag_count_o = fire && win.retag && !win.flush;
  assign unpark_o = (fire && win.retag && !to_ins && !win.flush) ||
                    (fire && win.flush && entry_pending(
      table_i[win.thread]
  )) || insert_written_i.valid;

  function automatic logic becomes_head(thread_ref_t head, thread_t thread);
    return head.valid && (head.thread == thread);
  endfunction

  // Only the thread and domain of the candidate are compared.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic leaves(unlink_t unlink[2], hold_t written, cand_t cand);
    return cand.valid && ((unlink[0].valid && (unlink[0].thread == cand.thread)) ||
                          (unlink[1].valid && (unlink[1].thread == cand.thread)) ||
                          (written.valid && (written.domain == cand.domain)));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Held-back heads are parked unless a pending re-tag went away since their query
  always_comb begin
    park_o = '0;
    if (!unpark_q && !unpark_o) begin
      for (int port = 0; port < 2; port++) begin
        if (direct_q[port].cand.valid && direct_q[port].blocked) begin
          park_o[direct_q[port].cand.thread] = 1'b1;
        end
      end
      if (c_q.cand.valid && c_q.blocked) begin
        park_o[c_q.cand.thread] = 1'b1;
      end
    end
  end

  // Direct candidates stay until they commit, are held back, or lose their place
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      logic    leave;
      thread_t thread;
      direct_d[port] = direct_q[port];
      leave = (source == ((port == 0) ? SRC_DIRECT0 : SRC_DIRECT1)) ||
              direct_q[port].blocked || leaves(unlink_o, insert_written_i, direct_q[port].cand);
      if (leave) begin
        direct_d[port].cand.valid = 1'b0;
      end
      thread = cmp_i[port].thread;
      if (!direct_d[port].cand.valid && cmp_i[port].accept && (table_i[thread].head || becomes_head(
              head_o, thread
          )) && !(insert_written_i.valid && (insert_written_i.domain == cmp_domain_i[port]))) begin
        direct_d[port].cand.valid        = 1'b1;
        direct_d[port].cand.thread       = thread;
        direct_d[port].cand.domain       = cmp_domain_i[port];
        direct_d[port].cand.stamp        = cmp_query_stamp_i[port];
        direct_d[port].cand.cls          = table_i[thread].cls;
        direct_d[port].cand.retag        = cmp_i[port].retag;
        direct_d[port].cand.retag_domain = cmp_i[port].retag_domain;
        direct_d[port].cand.synth        = 1'b0;
        direct_d[port].cand.flush        = 1'b0;
        direct_d[port].cand.expiry       = 1'b0;
        direct_d[port].blocked           = direct_pending[port];
        direct_d[port].older             = direct_older[port];
        direct_d[port].outcome           = cmp_outcome_i[port];
      end
    end
  end

  // Shared path: expiry, then flush, then the round-robin pick of the mask
  thread_mask_t busy_mask;
  thread_mask_t pick_request;
  thread_mask_t pick_grant;
  logic         pick_take;
  logic         expiry_take;
  logic         flush_take;
  logic         a_leave;
  logic         a_free;
  logic         a_grant;
  logic         a_needs_record  [2];
  logic         a_needs_context;
  cand_t        pick_cand;

  always_comb begin
    busy_mask = '0;
    for (int port = 0; port < 2; port++) begin
      if (direct_q[port].cand.valid) busy_mask[direct_q[port].cand.thread] = 1'b1;
    end
    if (chain_q.cand.valid) busy_mask[chain_q.cand.thread] = 1'b1;
    if (a_q.valid) busy_mask[a_q.thread] = 1'b1;
    if (c_q.cand.valid) busy_mask[c_q.cand.thread] = 1'b1;
    if (c_q.cand.valid && c_q.pair) busy_mask[c_q.pair_thread] = 1'b1;
  end

  assign pick_request = releasable & ~busy_mask;

  adc_rr_arb #(
      .N(NUM_THREADS)
  ) u_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (pick_request),
      .accept_i(pick_take),
      .grant_o (pick_grant)
  );

  always_comb begin
    pick_cand = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (pick_grant[t]) begin
        pick_cand = pick_cand | cand_of(table_i[t], thread_t'(t));
      end
    end
  end

  assign expiry_take = expire_i.valid && (table_i[expire_i.thread].head || becomes_head(
      head_o, expire_i.thread
  ));
  assign a_leave = leaves(unlink_o, insert_written_i, a_q);
  // The shared path moves on from flops and the predicted chain alone. A candidate that
  // another commit takes away in this cycle is dropped on its way into the next register.
  assign a_free = !a_q.valid || a_grant;
  assign flush_take = a_free && !expire_i.valid && flush_offer_i.valid &&
                      !busy_mask[flush_offer_i.thread];
  assign pick_take = a_free && !expire_i.valid && !flush_take && (pick_request != '0);

  always_comb begin
    a_d = a_q;
    if (a_free) begin
      a_d.valid = 1'b0;
    end
    if (expiry_take) begin
      a_d        = cand_of(table_i[expire_i.thread], expire_i.thread);
      a_d.synth  = 1'b1;
      a_d.retag  = 1'b0;
      a_d.expiry = 1'b1;
    end else if (flush_take) begin
      a_d       = cand_of(table_i[flush_offer_i.thread], flush_offer_i.thread);
      a_d.synth = table_i[flush_offer_i.thread].state != THR_DONE;
      a_d.retag = 1'b0;
      a_d.flush = 1'b1;
    end else if (pick_take) begin
      a_d = pick_cand;
    end else if (!a_free && a_leave) begin
      a_d.valid = 1'b0;
    end
    if (insert_written_i.valid && (insert_written_i.domain == a_d.domain)) begin
      a_d.valid = 1'b0;
    end
  end

  // Successor paired with an expired head
  // Only some fields of this entry are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t a_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only some fields of this entry are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t pair_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   pair_found;
  logic   pair_short;
  logic   chain_short;

  assign a_entry    = table_i[a_q.thread];
  assign pair_entry = table_i[a_entry.next];

  // Short queries: any pending re-tag into the domain, no stamp compare
  // Only some fields of this entry are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  cand_t   predicted;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    predicted_valid;
  source_e predicted_source;

  always_comb begin
    logic pair_hit;
    logic chain_hit;
    pair_hit  = 1'b0;
    chain_hit = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      pair_hit  = pair_hit || (pending_mask[t] && (table_i[t].retag_domain == a_q.domain));
      chain_hit = chain_hit || (pending_mask[t] && (table_i[t].retag_domain == predicted.domain));
    end
    pair_short  = pair_hit;
    chain_short = chain_hit;
  end

  assign pair_found = a_q.valid && a_q.expiry && a_entry.next_valid && pair_entry.linked &&
                      (pair_entry.state == THR_DONE) && !pair_entry.retag && !pair_short;

  // The commit expected from flops alone, for the chain lookup
  always_comb begin
    logic p_slow;
    logic p_chain;
    logic p_direct[2];
    p_slow = c_q.cand.valid && !c_q.blocked &&
        (c_q.cand.flush || !held(hold_insert_i, hold_flush_i, c_q.cand.domain));
    p_chain = chain_q.cand.valid && !held(hold_insert_i, hold_flush_i, chain_q.cand.domain);
    for (int port = 0; port < 2; port++) begin
      p_direct[port] = direct_q[port].cand.valid && !direct_q[port].blocked &&
          !held(hold_insert_i, hold_flush_i, direct_q[port].cand.domain);
    end
    predicted_source = SRC_NONE;
    if (skid_busy) begin
      predicted_source = SRC_NONE;
    end else if (p_slow && c_q.cand.expiry) begin
      predicted_source = SRC_SLOW;
    end else if (p_chain) begin
      predicted_source = SRC_CHAIN;
    end else if (p_slow && slow_first_q) begin
      predicted_source = SRC_SLOW;
    end else if (p_direct[0]) begin
      predicted_source = SRC_DIRECT0;
    end else if (p_direct[1]) begin
      predicted_source = SRC_DIRECT1;
    end else if (p_slow) begin
      predicted_source = SRC_SLOW;
    end
    predicted = '0;
    unique case (predicted_source)
      SRC_SLOW: predicted = c_q.cand;
      SRC_CHAIN: predicted = chain_q.cand;
      SRC_DIRECT0: predicted = direct_q[0].cand;
      SRC_DIRECT1: predicted = direct_q[1].cand;
      default: ;
    endcase
    predicted_valid = (predicted_source != SRC_NONE) && !predicted.flush;
  end

  // Chain successor of the expected commit
  thread_ref_t chain_next;
  entry_t      chain_entry;
  logic        chain_try;
  logic        chain_found;
  logic        chain_record;
  logic        chain_context;

  always_comb begin
    unique case (predicted_source)
      SRC_SLOW:
      chain_next = (c_q.pair) ?
          thread_ref_t'({table_i[c_q.pair_thread].next_valid, table_i[c_q.pair_thread].next}) :
          thread_ref_t'({table_i[c_q.cand.thread].next_valid, table_i[c_q.cand.thread].next});
      SRC_CHAIN: chain_next = next_of_chain;
      SRC_DIRECT0: chain_next = next_of_direct[0];
      SRC_DIRECT1: chain_next = next_of_direct[1];
      default: chain_next = '0;
    endcase
  end

  assign chain_entry = table_i[chain_next.thread];
  // The chain takes its RAM port before the short query has answered, which only decides
  // whether the chain candidate is kept.
  assign chain_try = predicted_valid && chain_next.valid && chain_entry.linked &&
                     (((chain_entry.state == THR_DONE) && !chain_entry.retag) ||
                      (chain_entry.state == THR_QUAR)) && !(a_q.valid && a_q.expiry);
  assign chain_found = chain_try && !chain_short;
  assign chain_record = chain_try && (chain_entry.state == THR_DONE);
  assign chain_context = chain_try && (chain_entry.state == THR_QUAR);

  // RAM reads: an expiry on the shared path goes first, then the chain, then the shared path
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      a_needs_record[port] = 1'b0;
    end
    a_needs_context = 1'b0;
    if (a_q.valid) begin
      if (a_q.expiry) begin
        a_needs_context = 1'b1;
        if (pair_found) a_needs_record[a_entry.next[THREAD_W-1]] = 1'b1;
      end else if (a_q.flush) begin
        a_needs_context = 1'b1;
        a_needs_record[a_q.thread[THREAD_W-1]] = 1'b1;
      end else if (a_q.synth) begin
        a_needs_context = 1'b1;
      end else begin
        a_needs_record[a_q.thread[THREAD_W-1]] = 1'b1;
      end
    end
    a_grant = a_q.valid;
    if (!a_q.expiry) begin
      if (chain_context && a_needs_context) a_grant = 1'b0;
      for (int port = 0; port < 2; port++) begin
        if (chain_record && (int'(chain_next.thread[THREAD_W-1]) == port) &&
            a_needs_record[port]) begin
          a_grant = 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      record_re_o[port]    = 1'b0;
      record_raddr_o[port] = a_q.thread[PORT_THREAD_W-1:0];
      if (chain_record && (int'(chain_next.thread[THREAD_W-1]) == port)) begin
        record_re_o[port]    = 1'b1;
        record_raddr_o[port] = chain_next.thread[PORT_THREAD_W-1:0];
      end else if (a_grant && a_needs_record[port]) begin
        record_re_o[port] = 1'b1;
        record_raddr_o[port] = a_q.expiry ? a_entry.next[PORT_THREAD_W-1:0] :
                                            a_q.thread[PORT_THREAD_W-1:0];
      end
    end
    context_re_o    = 1'b0;
    context_raddr_o = a_q.thread;
    if (chain_context) begin
      context_re_o    = 1'b1;
      context_raddr_o = chain_next.thread;
    end else if (a_grant && a_needs_context) begin
      context_re_o = 1'b1;
    end
  end

  // Next shared-path commit register
  always_comb begin
    c_d = '0;
    if (a_grant) begin
      c_d.cand        = a_q;
      c_d.blocked     = !a_q.flush && slow_pending;
      c_d.older       = !a_q.flush && slow_older;
      c_d.pair        = pair_found;
      c_d.pair_thread = a_entry.next;
      c_d.pair_cls    = pair_entry.cls;
    end
    if (a_leave) begin
      c_d.cand.valid = 1'b0;
    end
  end

  // Next chain register
  always_comb begin
    chain_d = '0;
    chain_d.cand = cand_of(chain_entry, chain_next.thread);
    chain_d.cand.valid = chain_found && fire && (source == predicted_source) &&
                         !((source == SRC_SLOW) && c_q.pair && !pair_ok) &&
                         !(insert_written_i.valid &&
                           (insert_written_i.domain == chain_entry.domain));
    chain_d.index      = (predicted_source == SRC_CHAIN) ?
        ((32'(chain_q.index) > CHAIN_LIMIT) ? chain_q.index : chain_q.index + 1'b1) :
        INDEX_W'(1);
  end

  // Record parity error of a head asks for a flush of its domain
  always_comb begin
    flush_req_o = '0;
    if (chain_q.cand.valid && chain_bad && !held(
            hold_insert_i, hold_flush_i, chain_q.cand.domain
        )) begin
      flush_req_o.valid  = 1'b1;
      flush_req_o.domain = chain_q.cand.domain;
      flush_req_o.thread = chain_q.cand.thread;
    end else if (c_q.cand.valid && c_bad && !c_q.blocked && !held(
            hold_insert_i, hold_flush_i, c_q.cand.domain
        )) begin
      flush_req_o.valid  = 1'b1;
      flush_req_o.domain = c_q.cand.domain;
      flush_req_o.thread = c_q.cand.thread;
    end
    flush_req_o.kind = ERR_PARITY_RECORD;
  end

  // Skid for releases committed while the arbiter is full
  logic handshake;

  always_comb begin
    if (skid_busy) begin
      rel_valid_o = skid_valid_q;
      rel_o       = skid_rel_q;
    end else begin
      rel_valid_o = {rel_fire[1], rel_fire[0]};
      rel_o       = rel_data;
    end
  end

  assign handshake = rel_valid_o[0] && rel_ready_i;

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      retire_o[slot].valid = handshake && rel_valid_o[slot];
      retire_o[slot].thread = skid_busy ? skid_thread_q[slot] : ((slot == 0) ? win.thread :
                                                                              c_q.pair_thread);
    end
  end

  // Context parity of a synthesized drop
  always_comb begin
    err_o        = '0;
    err_o.valid  = rel_fire[0] && win.synth && !win.flush && context_perr_i;
    err_o.kind   = ERR_PARITY_CONTEXT;
    err_o.thread = win.thread;
    err_o.aux    = 16'(win.domain);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      direct_q[0]      <= '0;
      direct_q[1]      <= '0;
      a_q              <= '0;
      c_q              <= '0;
      chain_q          <= '0;
      slow_first_q     <= 1'b0;
      unpark_q         <= 1'b0;
      skid_valid_q     <= '0;
      skid_rel_q[0]    <= '0;
      skid_rel_q[1]    <= '0;
      skid_thread_q[0] <= '0;
      skid_thread_q[1] <= '0;
      revoke_end_q     <= '0;
    end else begin
      direct_q[0] <= direct_d[0];
      direct_q[1] <= direct_d[1];
      a_q         <= a_d;
      c_q         <= c_d;
      chain_q     <= chain_d;
      unpark_q    <= unpark_o;
      if (source == SRC_SLOW) begin
        slow_first_q <= 1'b0;
      end else if (c_ok) begin
        slow_first_q <= 1'b1;
      end
      if (skid_busy) begin
        if (rel_ready_i) skid_valid_q <= '0;
      end else if (rel_fire[0] && !rel_ready_i) begin
        skid_valid_q     <= {rel_fire[1], rel_fire[0]};
        skid_rel_q       <= rel_data;
        skid_thread_q[0] <= win.thread;
        skid_thread_q[1] <= c_q.pair_thread;
      end
      revoke_end_q.valid  <= revoke_o.valid;
      revoke_end_q.kind   <= END_REVOKE;
      revoke_end_q.thread <= revoke_o.thread;
    end
  end

  assign revoke_end_o = revoke_end_q;

  logic [2*$bits(release_t)+1:0] rel_bundle;

  assign rel_bundle = {rel_valid_o, rel_o[0], rel_o[1]};

  `ADC_HANDSHAKE(ReleaseHold, rel_valid_o[0], rel_ready_i, rel_bundle)
  `ADC_NEVER(SecondWithoutFirst, rel_valid_o[1] && !rel_valid_o[0])
  `ADC_ASSERT(
      CommitFinishedHead,
      fire |-> (table_i[win.thread].linked && table_i[win.thread].head && ((table_i[win.thread].state == THR_DONE) || (table_i[win.thread].state == THR_QUAR) || win.flush)))
  `ADC_ASSERT(
      PairIsSuccessor,
      rel_fire[1] |-> (table_i[win.thread].next_valid && (table_i[win.thread].next == c_q.pair_thread) && (table_i[c_q.pair_thread].state == THR_DONE)))
  `ADC_ASSERT(ExpiryIsSynth, (fire && win.expiry) |-> (table_i[win.thread].state == THR_QUAR))
  `ADC_KNOWN(ReleaseKnown, rel_valid_o[0], rel_o[0])
  `ADC_COVER(CoverPair, rel_fire[1])
  `ADC_COVER(CoverChainLimit, chain_ok && !chain_go)
  `ADC_COVER(CoverSkid, rel_fire[0] && !rel_ready_i)
  `ADC_COVER(CoverInsert, to_ins)

endmodule
