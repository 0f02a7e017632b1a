// Release engine of the order tracker. Candidates come from the completion ports (direct),
// from the successor of the last commit (chain), and through one shared path from an
// expiry, the flush or a round-robin pick of the releasable mask. Every candidate has its
// query answered and its RAM data read in the cycle before it commits. One slot commits
// per cycle, and an expired head takes its finished successor along in the same slot. A
// mask candidate that loses the slot is picked again at once and then goes first. The
// shared path is loaded in adc_trk_pick, and the choice of the slot and the release itself
// are made in adc_trk_commit.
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
    output unlink_t      unlink_o     [2],
    output thread_mask_t unlink_mask_o,
    output thread_mask_t retag_clear_o,
    output thread_mask_t head_mask_o,
    output thread_ref_t  revoke_o,
    output thread_mask_t retire_mask_o,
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

  // Candidate registers (adc_trk_cand), their one-hot thread copies and successor copies
  direct_t      direct_q          [2];
  thread_mask_t direct_onehot_q   [2];
  thread_ref_t  direct_next_q     [2];
  successor_t   direct_successor_q[2];
  logic         direct_leave      [2];
  logic         direct_join       [2];
  cand_t        a_q;
  cand_t        a_d;
  thread_mask_t a_onehot_q;
  thread_mask_t a_onehot_d;
  logic         a_retry_q;
  logic         a_retry_d;
  slow_t        c_q;
  slow_t        c_d;
  thread_mask_t slow_onehot_q;
  thread_mask_t slow_onehot_d;
  thread_mask_t pair_onehot_q;
  thread_mask_t pair_onehot_d;
  thread_ref_t  slow_next_q;
  thread_ref_t  slow_next_d;
  successor_t   slow_successor_q;
  successor_t   slow_successor_d;
  thread_mask_t slow_busy_q;
  logic         retry_valid_q;
  logic         retry_valid_d;
  thread_mask_t retry_onehot_q;
  thread_mask_t retry_onehot_d;
  chain_t       chain_q;
  chain_t       chain_d;
  thread_mask_t chain_onehot_q;
  thread_mask_t chain_onehot_d;
  thread_ref_t  chain_next_q;
  thread_ref_t  chain_next_d;
  successor_t   chain_successor_q;
  successor_t   chain_successor_d;

  // Masks of the table
  thread_mask_t releasable;
  thread_mask_t pending_mask;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      releasable[t]   = entry_finished(table_i[t]) && table_i[t].head && !table_i[t].parked;
      pending_mask[t] = entry_pending(table_i[t]);
    end
  end

  // Re-tag of every thread as the table shows it in the next cycle, for the successor copies
  retag_view_t retag_next[NUM_THREADS];

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      retag_next[t].retag  = entry_pending(table_i[t]);
      retag_next[t].target = table_i[t].retag_domain;
      for (int port = 0; port < 2; port++) begin
        if (cmp_i[port].accept && (cmp_i[port].thread == thread_t'(t))) begin
          retag_next[t].retag  = cmp_i[port].retag;
          retag_next[t].target = cmp_i[port].retag_domain;
        end
      end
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
        .skip_i   ('0),
        .pending_o(direct_pending[port]),
        .older_o  (direct_older[port])
    );
  end

  adc_trk_qry u_slow_qry (
      .table_i  (table_i),
      .domain_i (a_q.retag ? a_q.retag_domain : a_q.domain),
      .stamp_i  (a_q.stamp),
      .skip_i   ('0),
      .pending_o(slow_pending),
      .older_o  (slow_older)
  );

  // Commit
  source_e           source;
  logic              direct_ok     [2];
  logic              slow_lost;
  logic              expiry_lost;
  hold_t             expiry_hold   [3];
  logic              fire;
  logic              pair_ok;
  logic              slow_first;
  logic              skid_busy;

  thread_ref_t       slot_next     [5];
  logic        [4:0] slot_next_sel;
  thread_ref_t       head_move;

  adc_trk_commit #(
      .BUILD(BUILD)
  ) u_commit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .table_i        (table_i),
      .direct_i       (direct_q),
      .slow_i         (c_q),
      .chain_i        (chain_q),
      .retry_wait_i   (retry_valid_q),
      .direct_onehot_i(direct_onehot_q),
      .slow_onehot_i  (slow_onehot_q),
      .pair_onehot_i  (pair_onehot_q),
      .chain_onehot_i (chain_onehot_q),
      .hold_insert_i  (hold_insert_i),
      .hold_flush_i   (hold_flush_i),
      .hold_expiry_i  (expiry_hold),
      .insert_ready_i (insert_ready_i),
      .insert_done_i  (insert_written_i.valid),
      .insert_start_o (insert_start_o),
      .insert_thread_o(insert_thread_o),
      .insert_domain_o(insert_domain_o),
      .insert_stamp_o (insert_stamp_o),
      .record_rdata_i (record_rdata_i),
      .record_perr_i  (record_perr_i),
      .context_rdata_i(context_rdata_i),
      .context_perr_i (context_perr_i),
      .source_o       (source),
      .direct_ok_o    (direct_ok),
      .slow_lost_o    (slow_lost),
      .expiry_lost_o  (expiry_lost),
      .pair_ok_o      (pair_ok),
      .slow_first_o   (slow_first),
      .skid_busy_o    (skid_busy),
      .slot_next_o    (slot_next),
      .slot_next_sel_o(slot_next_sel),
      .unlink_o       (unlink_o),
      .head_o         (head_move),
      .revoke_o       (revoke_o),
      .park_o         (park_o),
      .unpark_o       (unpark_o),
      .unlink_mask_o  (unlink_mask_o),
      .retag_clear_o  (retag_clear_o),
      .head_mask_o    (head_mask_o),
      .retire_mask_o  (retire_mask_o),
      .flush_done_o   (flush_done_o),
      .flush_next_o   (flush_next_o),
      .flush_req_o    (flush_req_o),
      .rel_valid_o    (rel_valid_o),
      .rel_ready_i    (rel_ready_i),
      .rel_o          (rel_o),
      .retag_count_o  (retag_count_o),
      .revoke_end_o   (revoke_end_o),
      .err_o          (err_o)
  );

  assign fire = source != SRC_NONE;

  // Successors for the chain lookup come from registers, so that the lookup reads the table
  // once. A successor linked behind a tail in the cycle its copy is taken shows up one cycle
  // late, which only delays a chain, and a candidate whose successor changes through an
  // insertion leaves its register anyway.

  function automatic logic becomes_head(thread_ref_t head, thread_t thread);
    return head.valid && (head.thread == thread);
  endfunction

  // The commit's source waits for the parity of the RAM data. We compare a thread with the
  // successor and the unlinked thread of every possible source first, and let the source pick
  // a single bit afterwards.
  function automatic logic heads_next(thread_ref_t next[5], logic [4:0] select, thread_t thread);
    logic hit;
    hit = 1'b0;
    for (int k = 0; k < 5; k++) begin
      hit = hit || (select[k] && next[k].valid && (next[k].thread == thread));
    end
    return hit;
  endfunction

  thread_t source_thread[4];

  assign source_thread[0] = c_q.cand.thread;
  assign source_thread[1] = chain_q.cand.thread;
  assign source_thread[2] = direct_q[0].cand.thread;
  assign source_thread[3] = direct_q[1].cand.thread;

  function automatic logic unlinked(source_e slot, thread_t by_source[4], thread_t thread);
    return ((slot == SRC_SLOW) && (by_source[0] == thread)) ||
           ((slot == SRC_CHAIN) && (by_source[1] == thread)) ||
           ((slot == SRC_DIRECT0) && (by_source[2] == thread)) ||
           ((slot == SRC_DIRECT1) && (by_source[3] == thread));
  endfunction

  // Only the thread and domain of the candidate are compared.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic leaves(source_e slot, thread_t by_source[4], unlink_t pair_unlink,
                                  hold_t written, cand_t cand);
    return cand.valid && (unlinked(slot, by_source, cand.thread) ||
                          (pair_unlink.valid && (pair_unlink.thread == cand.thread)) ||
                          (written.valid && (written.domain == cand.domain)));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Direct candidates leave when they could commit, whether they won the slot or not, when
  // held back, or when they lose their place. A loser waits in the mask. A completing thread
  // joins when it is or becomes head and no insertion is written into its domain.
  // A candidate of the domain being flushed leaves too, because the flush takes no thread
  // that sits in a candidate register and the hold would otherwise never end.
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      thread_t thread;
      direct_leave[port] = direct_ok[port] || direct_q[port].blocked ||
          (hold_flush_i.valid && (hold_flush_i.domain == direct_q[port].cand.domain)) ||
          leaves(source, source_thread, unlink_o[1], insert_written_i, direct_q[port].cand);
      thread = cmp_i[port].thread;
      direct_join[port] = (table_i[thread].head || heads_next(slot_next, slot_next_sel, thread)) &&
          !(insert_written_i.valid && (insert_written_i.domain == cmp_domain_i[port]));
    end
  end

  // Valid bits of the candidate registers, one copy per group of the pick
  localparam int unsigned PICK_GROUPS = (NUM_THREADS < 16) ? 1 : NUM_THREADS / 16;

  logic [3:0] valid_copy_q[PICK_GROUPS];

  // Shared path: expiry, then flush, then the round-robin pick of the mask
  logic    direct_valid [2];
  thread_t direct_thread[2];
  logic expire_heads_next;
  logic a_leave;
  logic a_grant;
  logic a_needs_record[2];
  logic a_needs_context;
  logic keep_front;
  thread_mask_t keep_onehot;

  assign direct_valid[0]   = direct_q[0].cand.valid;
  assign direct_valid[1]   = direct_q[1].cand.valid;
  assign direct_thread[0]  = direct_q[0].cand.thread;
  assign direct_thread[1]  = direct_q[1].cand.thread;
  assign expire_heads_next = heads_next(slot_next, slot_next_sel, expire_i.thread);

  adc_trk_pick u_pick (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .table_i            (table_i),
      .releasable_i       (releasable),
      .direct_valid_i     (direct_valid),
      .direct_thread_i    (direct_thread),
      .direct_onehot_i    (direct_onehot_q),
      .chain_valid_i      (chain_q.cand.valid),
      .chain_thread_i     (chain_q.cand.thread),
      .chain_onehot_i     (chain_onehot_q),
      .slow_i             (c_q),
      .slow_busy_i        (slow_busy_q),
      .valid_copy_i       (valid_copy_q),
      .expire_i           (expire_i),
      .expire_heads_next_i(expire_heads_next),
      .flush_offer_i      (flush_offer_i),
      .insert_written_i   (insert_written_i),
      .pick_i             (a_q),
      .pick_onehot_i      (a_onehot_q),
      .retry_valid_i      (retry_valid_q),
      .retry_onehot_i     (retry_onehot_q),
      .slow_lost_i        (slow_lost),
      .expiry_lost_i      (expiry_lost),
      .slow_onehot_i      (slow_onehot_q),
      .pick_o             (a_d),
      .pick_onehot_o      (a_onehot_d),
      .pick_retry_o       (a_retry_d),
      .retry_valid_o      (retry_valid_d),
      .retry_onehot_o     (retry_onehot_d),
      .expiry_hold_o      (expiry_hold),
      .keep_front_o       (keep_front),
      .keep_onehot_o      (keep_onehot)
  );

  // A shared-path candidate that another commit takes away in this cycle is dropped on its
  // way into the next register.
  assign a_leave = leaves(source, source_thread, unlink_o[1], insert_written_i, a_q);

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

  always_comb begin
    a_entry = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (a_onehot_q[t]) a_entry = a_entry | table_i[t];
    end
  end

  assign pair_entry = table_i[a_entry.next];

  // Only some fields of this entry are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  cand_t   predicted;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    predicted_valid;
  source_e predicted_source;

  // The commit expected from flops alone, for the chain lookup
  always_comb begin
    logic p_slow;
    logic p_chain;
    logic p_direct[2];
    p_slow = c_q.cand.valid && !c_q.blocked &&
        (c_q.cand.flush || !domain_held(hold_insert_i, hold_flush_i, c_q.cand.domain));
    p_chain = chain_q.cand.valid && !domain_held(hold_insert_i, hold_flush_i, chain_q.cand.domain);
    for (int port = 0; port < 2; port++) begin
      p_direct[port] = direct_q[port].cand.valid && !direct_q[port].blocked &&
          !domain_held(hold_insert_i, hold_flush_i, direct_q[port].cand.domain);
    end
    predicted_source = SRC_NONE;
    if (skid_busy) begin
      predicted_source = SRC_NONE;
    end else if (p_slow && c_q.cand.expiry) begin
      predicted_source = SRC_SLOW;
    end else if (p_slow && (c_q.retry || retry_valid_q)) begin
      predicted_source = SRC_SLOW;
    end else if (p_chain) begin
      predicted_source = SRC_CHAIN;
    end else if (p_slow && slow_first) begin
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
  thread_t chain_next;
  entry_t  chain_entry;
  logic    chain_try;
  logic    chain_found;
  logic    chain_record;
  logic    chain_context;

  always_comb begin
    unique case (predicted_source)
      SRC_SLOW: chain_next = slow_next_q.thread;
      SRC_CHAIN: chain_next = chain_next_q.thread;
      SRC_DIRECT0: chain_next = direct_next_q[0].thread;
      SRC_DIRECT1: chain_next = direct_next_q[1].thread;
      default: chain_next = '0;
    endcase
  end

  assign chain_entry = table_i[chain_next];

  // The one-hot copy of the chain thread is decoded from each successor register before the
  // source is known.
  always_comb begin
    unique case (predicted_source)
      SRC_SLOW: chain_onehot_d = thread_onehot(slow_next_q.thread);
      SRC_CHAIN: chain_onehot_d = thread_onehot(chain_next_q.thread);
      SRC_DIRECT0: chain_onehot_d = thread_onehot(direct_next_q[0].thread);
      SRC_DIRECT1: chain_onehot_d = thread_onehot(direct_next_q[1].thread);
      default: chain_onehot_d = thread_onehot('0);
    endcase
  end

  // Successor checks for every possible source in parallel, so that the RAM ports do not
  // wait for the source choice before the second table lookup. Each source also has its own
  // short query on its successor's stamp and effective domain, so that the predicted commit
  // only picks one result and is not in front of the compares.
  thread_mask_t chain_done_mask;
  thread_mask_t chain_quar_mask;
  thread_mask_t chain_retag_mask;
  logic         next_done          [4];
  logic         next_quar          [4];
  logic         next_retag         [4];
  domain_t      next_target        [4];
  logic         next_away          [4];
  logic         next_unknown       [4];
  domain_t      next_domain        [4];
  stamp_t       next_stamp         [4];
  logic         next_collide       [4];
  logic         chain_next_done;
  logic         chain_next_quar;
  logic         chain_next_retag;
  domain_t      chain_next_target;
  stamp_t       chain_next_stamp;
  logic         chain_next_collide;
  logic         a_reads_record     [2];
  logic         a_reads_context;

  // Reads of a shared-path candidate other than an expiry, from flops
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      a_reads_record[port] = a_q.valid && !a_q.expiry && (a_q.flush || !a_q.synth) &&
          (int'(a_q.thread[THREAD_W-1]) == port);
    end
    a_reads_context = a_q.valid && !a_q.expiry && (a_q.flush || a_q.synth);
  end

  always_comb begin
    thread_ref_t next_ref  [4];
    successor_t  next_info [4];
    domain_t     own_domain[4];
    for (int t = 0; t < NUM_THREADS; t++) begin
      chain_done_mask[t]  = table_i[t].linked && (table_i[t].state == THR_DONE);
      chain_quar_mask[t]  = table_i[t].linked && (table_i[t].state == THR_QUAR);
      chain_retag_mask[t] = table_i[t].linked && entry_pending(table_i[t]);
    end
    next_ref[0] = slow_next_q;
    next_ref[0].valid = slow_next_q.valid && !c_q.pair_refused;
    next_ref[1] = chain_next_q;
    next_ref[2] = direct_next_q[0];
    next_ref[3] = direct_next_q[1];
    next_info[0] = slow_successor_q;
    next_info[1] = chain_successor_q;
    next_info[2] = direct_successor_q[0];
    next_info[3] = direct_successor_q[1];
    own_domain[0] = c_q.cand.domain;
    own_domain[1] = chain_q.cand.domain;
    own_domain[2] = direct_q[0].cand.domain;
    own_domain[3] = direct_q[1].cand.domain;
    for (int k = 0; k < 4; k++) begin
      next_done[k] = next_ref[k].valid && chain_done_mask[next_ref[k].thread];
      next_quar[k] = next_ref[k].valid && chain_quar_mask[next_ref[k].thread];
      next_retag[k] = next_ref[k].valid && next_info[k].view.retag;
      next_target[k] = next_info[k].view.target;
      next_unknown[k] = next_ref[k].valid &&
          (chain_retag_mask[next_ref[k].thread] != next_info[k].view.retag);
      next_stamp[k] = next_info[k].stamp;
      next_domain[k] = next_retag[k] ? next_target[k] : own_domain[k];
      next_away[k] = next_retag[k] && (next_target[k] != own_domain[k]);
      next_collide[k] = (next_done[k] && a_reads_record[next_ref[k].thread[THREAD_W-1]]) ||
          (next_quar[k] && a_reads_context);
    end
    unique case (predicted_source)
      SRC_SLOW: begin
        chain_next_done    = next_done[0];
        chain_next_quar    = next_quar[0];
        chain_next_retag   = next_retag[0];
        chain_next_target  = next_target[0];
        chain_next_stamp   = next_stamp[0];
        chain_next_collide = next_collide[0];
      end
      SRC_CHAIN: begin
        chain_next_done    = next_done[1];
        chain_next_quar    = next_quar[1];
        chain_next_retag   = next_retag[1];
        chain_next_target  = next_target[1];
        chain_next_stamp   = next_stamp[1];
        chain_next_collide = next_collide[1];
      end
      SRC_DIRECT0: begin
        chain_next_done    = next_done[2];
        chain_next_quar    = next_quar[2];
        chain_next_retag   = next_retag[2];
        chain_next_target  = next_target[2];
        chain_next_stamp   = next_stamp[2];
        chain_next_collide = next_collide[2];
      end
      SRC_DIRECT1: begin
        chain_next_done    = next_done[3];
        chain_next_quar    = next_quar[3];
        chain_next_retag   = next_retag[3];
        chain_next_target  = next_target[3];
        chain_next_stamp   = next_stamp[3];
        chain_next_collide = next_collide[3];
      end
      default: begin
        chain_next_done    = 1'b0;
        chain_next_quar    = 1'b0;
        chain_next_retag   = 1'b0;
        chain_next_target  = '0;
        chain_next_stamp   = '0;
        chain_next_collide = 1'b0;
      end
    endcase
  end

  // The chain takes its RAM port before the short query has answered, which only decides
  // whether the chain candidate is kept. It gives way to a read of the shared path.
  assign chain_try = predicted_valid && (chain_next_done || chain_next_quar) &&
                     !(a_q.valid && a_q.expiry) && !chain_next_collide;
  assign chain_record = chain_try && chain_next_done;
  assign chain_context = chain_try && chain_next_quar;

  // Short queries of the successors. No chain is looked up while an expiry is in the query
  // stage, so the query of the shared path's successor serves the expiry pair in that cycle.
  // The pair's stamp is registered in the cycle the pick takes the expiry, from the kept
  // thread at a retake and from the applied one otherwise, so that the query's inputs all
  // come from flops.
  stamp_t       pair_stamp_q;
  stamp_t       pair_stamp_d;
  stamp_t       keep_stamp;
  logic         pair_lookup;
  logic         pair_ready;
  domain_t      short_domain  [4];
  stamp_t       short_stamp   [4];
  thread_mask_t short_skip    [4];
  logic         short_pending [4];
  logic         short_older   [4];
  logic         short_stop    [4];
  logic         chain_pending;
  logic         chain_older;
  logic         chain_stop;

  always_comb begin
    keep_stamp = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (keep_onehot[t]) keep_stamp = keep_stamp | table_i[t].succ_stamp;
    end
    pair_stamp_d = keep_front ? keep_stamp : table_i[expire_i.thread].succ_stamp;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_stamp_q <= '0;
    end else begin
      pair_stamp_q <= pair_stamp_d;
    end
  end

  assign pair_lookup = a_q.valid && a_q.expiry;

  // A source's own re-tag is still pending in its commit cycle. We leave it out of that
  // source's query when it is released at once, because it has left before the chained
  // successor commits. The chain forms only when the predicted source commits, so this is
  // exact. The expiry pair is not tied to that commit and skips nothing.
  assign short_skip[0] = (c_q.cand.retag && !c_q.older && !c_q.cand.flush && !pair_lookup) ?
      slow_onehot_q : '0;
  assign short_skip[1] = chain_onehot_q;
  assign short_skip[2] = (direct_q[0].cand.retag && !direct_q[0].older) ? direct_onehot_q[0] : '0;
  assign short_skip[3] = (direct_q[1].cand.retag && !direct_q[1].older) ? direct_onehot_q[1] : '0;

  for (genvar k = 0; k < 4; k++) begin : g_short_query
    if (k == 0) begin : g_pair
      assign short_domain[k] = pair_lookup ? a_q.domain : next_domain[k];
      assign short_stamp[k]  = pair_lookup ? pair_stamp_q : next_stamp[k];
    end else begin : g_chain
      assign short_domain[k] = next_domain[k];
      assign short_stamp[k]  = next_stamp[k];
    end

    adc_trk_qry u_qry (
        .table_i  (table_i),
        .domain_i (short_domain[k]),
        .stamp_i  (short_stamp[k]),
        .skip_i   (short_skip[k]),
        .pending_o(short_pending[k]),
        .older_o  (short_older[k])
    );

    // A re-tag successor chains only when it would be released at once. For a re-tag into
    // its own domain the older linked packet is the predecessor committing now, so older is
    // not asked.
    assign short_stop[k] = short_pending[k] || (next_away[k] && short_older[k]) || next_unknown[k];
  end

  always_comb begin
    unique case (predicted_source)
      SRC_SLOW: begin
        chain_pending = short_pending[0];
        chain_older   = short_older[0];
        chain_stop    = short_stop[0];
      end
      SRC_CHAIN: begin
        chain_pending = short_pending[1];
        chain_older   = short_older[1];
        chain_stop    = short_stop[1];
      end
      SRC_DIRECT0: begin
        chain_pending = short_pending[2];
        chain_older   = short_older[2];
        chain_stop    = short_stop[2];
      end
      SRC_DIRECT1: begin
        chain_pending = short_pending[3];
        chain_older   = short_older[3];
        chain_stop    = short_stop[3];
      end
      default: begin
        chain_pending = 1'b0;
        chain_older   = 1'b0;
        chain_stop    = 1'b0;
      end
    endcase
  end

  assign pair_ready = pair_lookup && a_entry.next_valid && pair_entry.linked &&
                      (pair_entry.state == THR_DONE) && !pair_entry.retag;
  assign pair_found = pair_ready && !short_pending[0];
  assign chain_found = chain_try && !chain_stop;

  // RAM reads: the shared path, and the chain on a port that the shared path leaves free
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      a_needs_record[port] = 1'b0;
    end
    a_needs_context = 1'b0;
    if (a_q.valid) begin
      if (a_q.expiry) begin
        // The successor's record is read before pair_found is known, so that the port enable
        // does not wait for the second table lookup. The chain is idle in this cycle.
        a_needs_context = 1'b1;
        if (a_entry.next_valid) a_needs_record[a_entry.next[THREAD_W-1]] = 1'b1;
      end else if (a_q.flush) begin
        a_needs_context = 1'b1;
        a_needs_record[a_q.thread[THREAD_W-1]] = 1'b1;
      end else if (a_q.synth) begin
        a_needs_context = 1'b1;
      end else begin
        a_needs_record[a_q.thread[THREAD_W-1]] = 1'b1;
      end
    end
  end

  assign a_grant = a_q.valid;

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      record_re_o[port] = a_grant && a_needs_record[port];
      record_raddr_o[port] = a_q.expiry ? a_entry.next[PORT_THREAD_W-1:0] :
                                          a_q.thread[PORT_THREAD_W-1:0];
      if (chain_record && (int'(chain_next[THREAD_W-1]) == port)) begin
        record_re_o[port]    = 1'b1;
        record_raddr_o[port] = chain_next[PORT_THREAD_W-1:0];
      end
    end
    context_re_o    = 1'b0;
    context_raddr_o = a_q.thread;
    if (chain_context) begin
      context_re_o    = 1'b1;
      context_raddr_o = chain_next;
    end else if (a_grant && a_needs_context) begin
      context_re_o = 1'b1;
    end
  end

  // Next shared-path commit register
  always_comb begin
    c_d = '0;
    slow_onehot_d = '0;
    pair_onehot_d = '0;
    slow_next_d = pair_found ? entry_next(pair_entry) : entry_next(a_entry);
    // The stamp follows a pair that its query may still refuse, so that it does not wait for
    // that query. A refused pair leaves the copy stale, so the chain does not look at it.
    slow_successor_d = {a_entry.succ_stamp, retag_next[a_entry.next]};
    if (pair_ready) slow_successor_d = {pair_entry.succ_stamp, retag_view_t'('0)};
    if (a_grant) begin
      slow_onehot_d    = a_onehot_q;
      pair_onehot_d    = thread_onehot(a_entry.next);
      c_d.cand         = a_q;
      // A re-tag is handed to the inserter rather than held, as in the direct registers
      c_d.blocked      = !a_q.flush && slow_pending && !a_q.retag;
      c_d.older        = !a_q.flush && (slow_older || slow_pending);
      c_d.pair         = pair_found;
      c_d.pair_refused = pair_ready && !pair_found;
      c_d.pair_thread  = a_entry.next;
      c_d.pair_cls     = pair_entry.cls;
      c_d.retry        = a_retry_q;
    end
    if (a_leave) begin
      c_d.cand.valid = 1'b0;
    end
  end

  // Next chain register
  always_comb begin
    chain_d = '0;
    chain_d.cand = cand_of(chain_entry, chain_next);
    chain_next_d = entry_next(chain_entry);
    chain_successor_d = {chain_entry.succ_stamp, retag_next[chain_entry.next]};
    chain_d.cand.valid = chain_found && fire && (source == predicted_source) &&
                         !((source == SRC_SLOW) && c_q.pair && !pair_ok) &&
                         !(insert_written_i.valid &&
                           (insert_written_i.domain == chain_entry.domain));
    chain_d.index      = (predicted_source == SRC_CHAIN) ?
        ((32'(chain_q.index) > CHAIN_LIMIT) ? chain_q.index : chain_q.index + 1'b1) :
        CHAIN_INDEX_W'(1);
  end

  adc_trk_cand u_cand (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .table_i           (table_i),
      .cmp_i             (cmp_i),
      .cmp_outcome_i     (cmp_outcome_i),
      .cmp_domain_i      (cmp_domain_i),
      .cmp_query_stamp_i (cmp_query_stamp_i),
      .retag_next_i      (retag_next),
      .cmp_pending_i     (direct_pending),
      .cmp_older_i       (direct_older),
      .direct_leave_i    (direct_leave),
      .direct_join_i     (direct_join),
      .direct_o          (direct_q),
      .direct_onehot_o   (direct_onehot_q),
      .direct_next_o     (direct_next_q),
      .direct_successor_o(direct_successor_q),
      .pick_i            (a_d),
      .pick_onehot_i     (a_onehot_d),
      .pick_retry_i      (a_retry_d),
      .pick_o            (a_q),
      .pick_onehot_o     (a_onehot_q),
      .pick_retry_o      (a_retry_q),
      .slow_i            (c_d),
      .slow_onehot_i     (slow_onehot_d),
      .pair_onehot_i     (pair_onehot_d),
      .slow_next_i       (slow_next_d),
      .slow_successor_i  (slow_successor_d),
      .slow_o            (c_q),
      .slow_onehot_o     (slow_onehot_q),
      .pair_onehot_o     (pair_onehot_q),
      .slow_next_o       (slow_next_q),
      .slow_successor_o  (slow_successor_q),
      .slow_busy_o       (slow_busy_q),
      .retry_valid_i     (retry_valid_d),
      .retry_onehot_i    (retry_onehot_d),
      .retry_valid_o     (retry_valid_q),
      .retry_onehot_o    (retry_onehot_q),
      .chain_i           (chain_d),
      .chain_onehot_i    (chain_onehot_d),
      .chain_next_i      (chain_next_d),
      .chain_successor_i (chain_successor_d),
      .chain_o           (chain_q),
      .chain_onehot_o    (chain_onehot_q),
      .chain_next_o      (chain_next_q),
      .chain_successor_o (chain_successor_q),
      .valid_copy_o      (valid_copy_q)
  );

  `ADC_ASSERT(HeadsNextDirect0, heads_next(slot_next, slot_next_sel, cmp_i[0].thread
              ) == becomes_head(head_move, cmp_i[0].thread))
  `ADC_ASSERT(HeadsNextDirect1, heads_next(slot_next, slot_next_sel, cmp_i[1].thread
              ) == becomes_head(head_move, cmp_i[1].thread))
  `ADC_ASSERT(HeadsNextExpiry, heads_next(slot_next, slot_next_sel, expire_i.thread
              ) == becomes_head(head_move, expire_i.thread))
  `ADC_ASSERT(UnlinkedShared, unlinked(source, source_thread, a_q.thread
              ) == (unlink_o[0].valid && (unlink_o[0].thread == a_q.thread)))
  `ADC_ASSERT(UnlinkedDirect0, unlinked(source, source_thread, direct_q[0].cand.thread
              ) == (unlink_o[0].valid && (unlink_o[0].thread == direct_q[0].cand.thread)))
  `ADC_ASSERT(UnlinkedDirect1, unlinked(source, source_thread, direct_q[1].cand.thread
              ) == (unlink_o[0].valid && (unlink_o[0].thread == direct_q[1].cand.thread)))
  `ADC_NEVER(
      ChainReadCollision,
      (chain_record && a_needs_record[chain_next[THREAD_W-1]]) || (chain_context && a_needs_context))
  `ADC_COVER(CoverChainGivesWay,
             predicted_valid && (chain_next_done || chain_next_quar) && chain_next_collide)
  `ADC_COVER(CoverChainFromDirect, chain_found && (predicted_source == SRC_DIRECT0))
  `ADC_COVER(CoverChainFromSlow, chain_found && (predicted_source == SRC_SLOW))

  // The successor's stamp, re-tag flag and target, taken per source, are those of the entry
  // that the chain reads.
  `ADC_ASSERT(ChainSuccessorStamp, chain_try |-> (chain_next_stamp == chain_entry.stamp))
  `ADC_ASSERT(ChainSuccessorRetag, chain_found |-> (chain_next_retag == entry_pending(chain_entry)))
  `ADC_ASSERT(ChainSuccessorTarget,
              (chain_try && chain_next_retag) |-> (chain_next_target == chain_entry.retag_domain))
  `ADC_ASSERT(
      PairSuccessorStamp,
      (pair_lookup && a_entry.next_valid && pair_entry.linked) |-> (a_entry.succ_stamp == pair_entry.stamp))
  `ADC_ASSERT(
      PairStamp,
      (pair_lookup && a_entry.next_valid && (pair_entry.state == THR_DONE)) |-> (pair_stamp_q == a_entry.succ_stamp))
  `ADC_NEVER(
      ChainAwayOlder,
      chain_d.cand.valid && chain_d.cand.retag && chain_older && (chain_d.cand.retag_domain != chain_d.cand.domain))
  `ADC_NEVER(ChainPending, chain_d.cand.valid && chain_pending)
  `ADC_NEVER(ChainAfterRefusedPair,
             chain_try && (predicted_source == SRC_SLOW) && c_q.cand.valid && c_q.pair_refused)
  `ADC_COVER(CoverChainRetag, chain_found && chain_next_retag)
  `ADC_COVER(CoverChainRetagAway,
             chain_found && chain_next_retag && (chain_next_target != predicted.domain))
  `ADC_COVER(CoverPairRetagWaits,
             pair_lookup && a_entry.next_valid && pair_entry.linked && entry_pending(pair_entry))

`ifndef SYNTHESIS
  // A younger pending re-tag into the successor's domain no longer stops the chain or the pair.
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
      chain_next_retag ? chain_next_target : predicted.domain,
      chain_next_stamp
  );
  assign pair_younger = younger_pending(table_i, pending_mask, a_q.domain, a_entry.succ_stamp);

  `ADC_COVER(CoverChainPastYounger, chain_found && chain_younger)
  `ADC_COVER(CoverPairPastYounger, pair_found && pair_younger)

  // A re-tag left out of the chain's query leaves in the cycle the chain forms.
  thread_mask_t chain_skip;

  always_comb begin
    unique case (predicted_source)
      SRC_SLOW: chain_skip = short_skip[0];
      SRC_CHAIN: chain_skip = short_skip[1];
      SRC_DIRECT0: chain_skip = short_skip[2];
      SRC_DIRECT1: chain_skip = short_skip[3];
      default: chain_skip = '0;
    endcase
  end

  `ADC_ASSERT(ChainSkipReleased, chain_d.cand.valid |-> ((chain_skip & ~retag_clear_o) == '0))
  `ADC_COVER(CoverChainSkip, chain_d.cand.valid && ((chain_skip & pending_mask) != '0))
`endif

endmodule
