// Release engine of the order tracker. Candidates come from the completion ports (direct),
// from the successor of the last commit (chain), and through one shared path from an
// expiry, the flush or a round-robin pick of the releasable mask. Every candidate has its
// query answered and its RAM data read in the cycle before it commits. One slot commits
// per cycle, and an expired head takes its finished successor along in the same slot. A
// mask candidate that loses the slot is picked again at once and then goes first. The
// shared path is loaded in adc_trk_pick, the chain's successor is looked up in adc_trk_chain,
// and the choice of the slot and the release itself are made in adc_trk_commit.
module adc_trk_rel
  import adc_pkg::*;
  import adc_trk_pkg::*;
#(
    parameter  build_e      BUILD  = BUILD_INGRESS,
    localparam int unsigned REC_W  = record_width(BUILD),
    localparam int unsigned OFFERS = int'(SRC_DIRECT1) + 1
) (
    input logic   clk_i,
    input logic   rst_ni,
    input entry_t table_i[NUM_THREADS],

    // Direct candidates from the completion ports
    input cmp_event_t                    cmp_i             [2],
    input logic       [PORT_THREADS-1:0] cmp_onehot_i      [2],
    input outcome_t                      cmp_outcome_i     [2],
    input domain_t                       cmp_domain_i      [2],
    input domain_t                       cmp_query_domain_i[2],
    input stamp_t                        cmp_query_stamp_i [2],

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

    // Offers of the commit to the enqueue arbiter
    output logic     [       1:0] offer_valid_o[OFFERS],
    output release_t              offer_o      [OFFERS],
    output logic     [OFFERS-1:0] offer_pick_o,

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

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      releasable[t] = entry_finished(table_i[t]) && table_i[t].head && !table_i[t].parked;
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
      .offer_valid_o  (offer_valid_o),
      .offer_o        (offer_o),
      .offer_pick_o   (offer_pick_o),
      .retag_count_o  (retag_count_o),
      .revoke_end_o   (revoke_end_o),
      .err_o          (err_o)
  );

  // Successors for the chain lookup come from registers, so that the lookup starts at the
  // successor's entry. A successor linked behind a tail in the cycle its copy is taken shows
  // up one cycle late, which only delays a chain, and a candidate whose successor changes
  // through an insertion leaves its register anyway.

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

  // Shared-path candidate's entry
  // Only some fields of this entry are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t a_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    a_entry = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (a_onehot_q[t]) a_entry = a_entry | table_i[t];
    end
  end

  // The commit expected from flops alone, one bit per source and one for none, for the chain
  // lookup
  localparam int unsigned SOURCES = 4;
  localparam int unsigned NONE = SOURCES;

  logic [SOURCES:0] expected;
  logic             retry_wait_q;
  logic             predicted_valid;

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
    expected = '0;
    if (skid_busy) begin
      expected[NONE] = 1'b1;
    end else if (p_slow && c_q.cand.expiry) begin
      expected[0] = 1'b1;
    end else if (p_slow && (c_q.retry || retry_wait_q)) begin
      expected[0] = 1'b1;
    end else if (p_chain) begin
      expected[1] = 1'b1;
    end else if (p_slow && slow_first) begin
      expected[0] = 1'b1;
    end else if (p_direct[0]) begin
      expected[2] = 1'b1;
    end else if (p_direct[1]) begin
      expected[3] = 1'b1;
    end else if (p_slow) begin
      expected[0] = 1'b1;
    end else begin
      expected[NONE] = 1'b1;
    end
    predicted_valid = !expected[NONE] && !(expected[0] && c_q.cand.flush) &&
        !(expected[1] && chain_q.cand.flush) && !(expected[2] && direct_q[0].cand.flush) &&
        !(expected[3] && direct_q[1].cand.flush);
  end

  // Copies of the expiry flag, two per group of the pair query, and of the pick's one-hot
  // thread for the pair's reads
  localparam int unsigned QUERY_GROUPS = (NUM_THREADS < 8) ? 1 : NUM_THREADS / 8;

  logic         [1:0] pair_lookup_q       [QUERY_GROUPS];
  thread_mask_t       expiry_onehot_q     [           2];

  // Chain lookup and expiry pair
  thread_t            chain_next;
  logic               chain_try;
  logic               chain_record;
  logic               chain_context;
  logic               chain_next_done;
  logic               chain_next_quar;
  logic               chain_next_collide;
  logic               pair_ready;
  logic               pair_found;
  // Only some fields of this entry are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t             pair_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  thread_mask_t       direct_next_onehot_q[           2];
  thread_mask_t       slow_next_onehot_q;
  thread_mask_t       slow_next_onehot_d;
  thread_mask_t       chain_next_onehot_q;
  thread_mask_t       chain_next_onehot_d;

  adc_trk_chain u_chain (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .table_i             (table_i),
      .retag_next_i        (retag_next),
      .expected_i          (expected),
      .chain_try_i         (chain_try),
      .chain_thread_o      (chain_next),
      .successor_done_o    (chain_next_done),
      .successor_quar_o    (chain_next_quar),
      .successor_collide_o (chain_next_collide),
      .source_i            (source),
      .pair_ok_i           (pair_ok),
      .insert_written_i    (insert_written_i),
      .pick_i              (a_q),
      .pick_entry_i        (a_entry),
      .pair_lookup_i       (pair_lookup_q),
      .expiry_onehot_i     (expiry_onehot_q),
      .slow_i              (c_q),
      .slow_onehot_i       (slow_onehot_q),
      .slow_next_i         (slow_next_q),
      .slow_next_onehot_i  (slow_next_onehot_q),
      .slow_successor_i    (slow_successor_q),
      .chain_i             (chain_q),
      .chain_onehot_i      (chain_onehot_q),
      .chain_next_i        (chain_next_q),
      .chain_next_onehot_i (chain_next_onehot_q),
      .chain_successor_i   (chain_successor_q),
      .direct_i            (direct_q),
      .direct_onehot_i     (direct_onehot_q),
      .direct_next_i       (direct_next_q),
      .direct_next_onehot_i(direct_next_onehot_q),
      .direct_successor_i  (direct_successor_q),
      .chain_o             (chain_d),
      .chain_onehot_o      (chain_onehot_d),
      .chain_next_o        (chain_next_d),
      .chain_next_onehot_o (chain_next_onehot_d),
      .chain_successor_o   (chain_successor_d),
      .expire_thread_i     (expire_i.thread),
      .keep_front_i        (keep_front),
      .keep_onehot_i       (keep_onehot),
      .pair_entry_o        (pair_entry),
      .pair_ready_o        (pair_ready),
      .pair_found_o        (pair_found),
      .retag_clear_i       (retag_clear_o)
  );

  // The chain takes its RAM port before the short query has answered, which only decides
  // whether the chain candidate is kept. It gives way to a read of the shared path.
  assign chain_try = predicted_valid && (chain_next_done || chain_next_quar) &&
                     !(a_q.valid && a_q.expiry) && !chain_next_collide;
  assign chain_record = chain_try && chain_next_done;
  assign chain_context = chain_try && chain_next_quar;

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

  // The shared path's successor copy chooses between the pair's successor and the expired
  // head's on the pair query, which arrives late. The choice enters at the upper half of the
  // decode, so that it drives a few dozen gates rather than one per thread.
  localparam int unsigned LOW_W = THREAD_W / 2;
  localparam int unsigned HIGH_W = THREAD_W - LOW_W;

  function automatic thread_mask_t onehot_either(logic take_first, thread_t first, thread_t second);
    logic         [2**HIGH_W-1:0] first_high;
    logic         [2**HIGH_W-1:0] second_high;
    logic         [ 2**LOW_W-1:0] first_low;
    logic         [ 2**LOW_W-1:0] second_low;
    thread_mask_t                 onehot;
    for (int h = 0; h < 2 ** HIGH_W; h++) begin
      first_high[h]  = take_first && (first[THREAD_W-1:LOW_W] == HIGH_W'(h));
      second_high[h] = !take_first && (second[THREAD_W-1:LOW_W] == HIGH_W'(h));
    end
    for (int l = 0; l < 2 ** LOW_W; l++) begin
      first_low[l]  = first[LOW_W-1:0] == LOW_W'(l);
      second_low[l] = second[LOW_W-1:0] == LOW_W'(l);
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      onehot[t] = (first_high[t/(2**LOW_W)] && first_low[t%(2**LOW_W)]) ||
          (second_high[t/(2**LOW_W)] && second_low[t%(2**LOW_W)]);
    end
    return onehot;
  endfunction

  // Next shared-path commit register
  always_comb begin
    c_d = '0;
    slow_onehot_d = '0;
    pair_onehot_d = '0;
    slow_next_d = pair_found ? entry_next(pair_entry) : entry_next(a_entry);
    slow_next_onehot_d = onehot_either(pair_found, pair_entry.next, a_entry.next);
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

  adc_trk_cand u_cand (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .table_i             (table_i),
      .cmp_i               (cmp_i),
      .cmp_onehot_i        (cmp_onehot_i),
      .cmp_outcome_i       (cmp_outcome_i),
      .cmp_domain_i        (cmp_domain_i),
      .cmp_query_stamp_i   (cmp_query_stamp_i),
      .retag_next_i        (retag_next),
      .cmp_pending_i       (direct_pending),
      .cmp_older_i         (direct_older),
      .direct_leave_i      (direct_leave),
      .direct_join_i       (direct_join),
      .direct_o            (direct_q),
      .direct_onehot_o     (direct_onehot_q),
      .direct_next_o       (direct_next_q),
      .direct_next_onehot_o(direct_next_onehot_q),
      .direct_successor_o  (direct_successor_q),
      .pick_i              (a_d),
      .pick_onehot_i       (a_onehot_d),
      .pick_retry_i        (a_retry_d),
      .pick_o              (a_q),
      .pick_onehot_o       (a_onehot_q),
      .pick_retry_o        (a_retry_q),
      .pair_lookup_o       (pair_lookup_q),
      .expiry_onehot_o     (expiry_onehot_q),
      .slow_i              (c_d),
      .slow_onehot_i       (slow_onehot_d),
      .pair_onehot_i       (pair_onehot_d),
      .slow_next_i         (slow_next_d),
      .slow_next_onehot_i  (slow_next_onehot_d),
      .slow_successor_i    (slow_successor_d),
      .slow_o              (c_q),
      .slow_onehot_o       (slow_onehot_q),
      .pair_onehot_o       (pair_onehot_q),
      .slow_next_o         (slow_next_q),
      .slow_next_onehot_o  (slow_next_onehot_q),
      .slow_successor_o    (slow_successor_q),
      .slow_busy_o         (slow_busy_q),
      .retry_valid_i       (retry_valid_d),
      .retry_onehot_i      (retry_onehot_d),
      .retry_valid_o       (retry_valid_q),
      .retry_wait_o        (retry_wait_q),
      .retry_onehot_o      (retry_onehot_q),
      .chain_i             (chain_d),
      .chain_onehot_i      (chain_onehot_d),
      .chain_next_i        (chain_next_d),
      .chain_next_onehot_i (chain_next_onehot_d),
      .chain_successor_i   (chain_successor_d),
      .chain_o             (chain_q),
      .chain_onehot_o      (chain_onehot_q),
      .chain_next_o        (chain_next_q),
      .chain_next_onehot_o (chain_next_onehot_q),
      .chain_successor_o   (chain_successor_q),
      .valid_copy_o        (valid_copy_q)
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

endmodule
