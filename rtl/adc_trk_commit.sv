// Commit of the release engine. Each cycle it picks the first candidate that may commit from
// the expiry pair, a retried shared-path candidate, the chain, the direct registers and the
// shared path, builds the release
// from the completion register or the RAM data, and hands the list update to the thread
// table. A slot committed while the enqueue arbiter is not ready waits in a two-release skid.
module adc_trk_commit
  import adc_pkg::*;
  import adc_trk_pkg::*;
#(
    parameter  build_e      BUILD = BUILD_INGRESS,
    localparam int unsigned REC_W = record_width(BUILD)
) (
    input logic   clk_i,
    input logic   rst_ni,
    input entry_t table_i[NUM_THREADS],

    // Candidate registers
    input direct_t direct_i[2],
    // The refused-pair mark of the shared-path register is read only by the chain lookup.
    /* verilator lint_off UNUSEDSIGNAL */
    input slow_t   slow_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input chain_t  chain_i,
    input logic    retry_wait_i,

    // One-hot copies of their threads
    input thread_mask_t direct_onehot_i[2],
    input thread_mask_t slow_onehot_i,
    input thread_mask_t pair_onehot_i,
    input thread_mask_t chain_onehot_i,

    // Holds and the inserter
    input  hold_t   hold_insert_i,
    input  hold_t   hold_flush_i,
    input  hold_t   hold_expiry_i [3],
    input  logic    insert_ready_i,
    input  logic    insert_done_i,
    output logic    insert_start_o,
    output thread_t insert_thread_o,
    output domain_t insert_domain_o,
    output stamp_t  insert_stamp_o,

    // RAM data read in the previous cycle
    input logic     [REC_W-1:0] record_rdata_i [2],
    input logic                 record_perr_i  [2],
    input context_t             context_rdata_i,
    input logic                 context_perr_i,

    // Choice of the slot
    output source_e source_o,
    output logic    direct_ok_o [2],
    output logic    slow_lost_o,
    output logic    expiry_lost_o,
    output logic    pair_ok_o,
    output logic    slow_first_o,
    output logic    skid_busy_o,

    // Successor of every possible last thread, and which one becomes head
    output thread_ref_t       slot_next_o    [5],
    output logic        [4:0] slot_next_sel_o,

    // Thread table updates
    output unlink_t      unlink_o[2],
    output thread_ref_t  head_o,
    output thread_ref_t  revoke_o,
    output thread_mask_t park_o,
    output logic         unpark_o,

    // The same updates as one bit per thread
    output thread_mask_t unlink_mask_o,
    output thread_mask_t retag_clear_o,
    output thread_mask_t head_mask_o,
    output thread_mask_t retire_mask_o,

    // Flush
    output thread_ref_t flush_done_o,
    output thread_ref_t flush_next_o,
    output flush_req_t  flush_req_o,

    // Releases to the enqueue arbiter
    output logic     [1:0] rel_valid_o,
    input  logic           rel_ready_i,
    output release_t       rel_o      [2],

    output logic        retag_count_o,
    output thread_end_t revoke_end_o,
    output err_event_t  err_o
);

  `include "adc_assert.svh"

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
  logic              slow_first_q;
  logic              unpark_q;
  logic        [1:0] skid_valid_q;
  release_t          skid_rel_q     [2];
  thread_t           skid_thread_q  [2];
  thread_end_t       revoke_end_q;

  // Commit eligibility
  logic              direct_ok      [2];
  logic              direct_to_ins  [2];
  logic              chain_clear;
  logic              chain_ok;
  logic              chain_bad;
  logic              slow_clear;
  logic              slow_ok;
  logic              slow_bad;
  logic              slow_to_ins;
  logic              pair_ok;
  logic              skid_busy;
  logic              others_waiting;
  logic              slow_ahead;
  logic              chain_go;
  source_e           source;

  assign skid_busy = skid_valid_q != 2'b00;

  // Hand-overs into the domain of an expiry on its way to commit wait until it has left, so
  // that a run of insertions cannot hold the domain at every retake of the expiry. An expiry
  // at commit needs no compare, because no hand-over can fire beside it (see
  // InsertBesideExpiry).
  function automatic logic expiry_guarded(hold_t guard[3], domain_t domain);
    logic hit;
    hit = 1'b0;
    for (int k = 0; k < 3; k++) hit = hit || (guard[k].valid && (guard[k].domain == domain));
    return hit;
  endfunction

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      // Only some fields of this entry are read here.
      /* verilator lint_off UNUSEDSIGNAL */
      cand_t cand;
      /* verilator lint_on UNUSEDSIGNAL */
      cand = direct_i[port].cand;
      direct_to_ins[port] = cand.retag && direct_i[port].older;
      direct_ok[port] = cand.valid && !direct_i[port].blocked &&
          !domain_held(hold_insert_i, hold_flush_i, cand.domain) &&
          !(cand.retag && domain_held(hold_insert_i, hold_flush_i, cand.retag_domain)) &&
          (!direct_to_ins[port] ||
           (insert_ready_i && !expiry_guarded(hold_expiry_i, cand.retag_domain)));
    end
  end

  assign chain_bad = !chain_i.cand.synth && record_perr_i[chain_i.cand.thread[THREAD_W-1]];
  assign chain_clear = chain_i.cand.valid && !domain_held(
      hold_insert_i, hold_flush_i, chain_i.cand.domain
  ) && !(chain_i.cand.retag && domain_held(
      hold_insert_i, hold_flush_i, chain_i.cand.retag_domain
  ));
  assign chain_ok = chain_clear && !chain_bad;

  assign slow_to_ins = slow_i.cand.retag && slow_i.older && !slow_i.cand.flush;
  assign slow_bad = !slow_i.cand.synth && !slow_i.cand.flush && record_perr_i[slow_i.cand.thread[THREAD_W-1]];
  assign slow_clear = slow_i.cand.valid && !slow_i.blocked && (slow_i.cand.flush || !domain_held(
      hold_insert_i, hold_flush_i, slow_i.cand.domain
  )) && !(slow_i.cand.retag && !slow_i.cand.flush && domain_held(
      hold_insert_i, hold_flush_i, slow_i.cand.retag_domain
  )) && (!slow_to_ins || (insert_ready_i && !expiry_guarded(
      hold_expiry_i, slow_i.cand.retag_domain
  )));
  assign slow_ok = slow_clear && !slow_bad;
  assign pair_ok = slow_i.pair && !record_perr_i[slow_i.pair_thread[THREAD_W-1]];

  // Chain limit, only when another candidate could take the slot
  assign others_waiting = direct_ok[0] || direct_ok[1] || (slow_ok && !slow_i.cand.expiry);
  assign chain_go = chain_ok && ((32'(chain_i.index) <= CHAIN_LIMIT) || !others_waiting);

  // A retried candidate cannot lose again, and neither can the ones behind it while the retry
  // waits for its pick, so that one retry register is enough.
  assign slow_ahead = slow_ok && (slow_i.retry || retry_wait_i);

  // Source of the slot, one bit per source
  localparam int unsigned SOURCES = 4;
  localparam int unsigned SEL_SLOW = 0;
  localparam int unsigned SEL_CHAIN = 1;
  localparam int unsigned SEL_DIRECT0 = 2;
  localparam int unsigned SEL_DIRECT1 = 3;

  typedef logic [SOURCES-1:0] source_mask_t;

  // The record parity settles slow_bad and chain_bad late, behind the RAM read. We pick the
  // source from the other terms for each of their four values, and the parity only chooses
  // among the four picks. The kept nets stop synthesis from folding it back into one chain.
  (* keep *)source_mask_t pick_by_parity[4];
  (* keep *)source_mask_t source_sel;

  always_comb begin
    logic [1:0] bad;
    logic       slow_case;
    logic       chain_case;
    logic       others_case;
    logic       chain_case_go;
    for (int c = 0; c < 4; c++) begin
      bad = 2'(c);
      slow_case = slow_clear && !bad[0];
      chain_case = chain_clear && !bad[1];
      others_case = direct_ok[0] || direct_ok[1] || (slow_case && !slow_i.cand.expiry);
      chain_case_go = chain_case && ((32'(chain_i.index) <= CHAIN_LIMIT) || !others_case);
      pick_by_parity[c] = '0;
      if (skid_busy) begin
        pick_by_parity[c] = '0;
      end else if (slow_case && (slow_i.cand.expiry || slow_i.retry || retry_wait_i)) begin
        pick_by_parity[c][SEL_SLOW] = 1'b1;
      end else if (chain_case_go) begin
        pick_by_parity[c][SEL_CHAIN] = 1'b1;
      end else if (slow_case && slow_first_q) begin
        pick_by_parity[c][SEL_SLOW] = 1'b1;
      end else if (direct_ok[0]) begin
        pick_by_parity[c][SEL_DIRECT0] = 1'b1;
      end else if (direct_ok[1]) begin
        pick_by_parity[c][SEL_DIRECT1] = 1'b1;
      end else if (slow_case) begin
        pick_by_parity[c][SEL_SLOW] = 1'b1;
      end
    end
  end

  // A parity error counts only for a candidate that is otherwise clear. The RAM data of an
  // idle candidate can be unknown in simulation, and the AND-OR keeps it from the pick.
  logic [1:0] bad_case;

  assign bad_case = {chain_clear && chain_bad, slow_clear && slow_bad};

  always_comb begin
    source_sel = '0;
    for (int c = 0; c < 4; c++) begin
      source_sel = source_sel | ({SOURCES{bad_case == 2'(c)}} & pick_by_parity[c]);
    end
  end

  always_comb begin
    source = SRC_NONE;
    if (source_sel[SEL_SLOW]) source = SRC_SLOW;
    if (source_sel[SEL_CHAIN]) source = SRC_CHAIN;
    if (source_sel[SEL_DIRECT0]) source = SRC_DIRECT0;
    if (source_sel[SEL_DIRECT1]) source = SRC_DIRECT1;
  end

  // Winner of the slot
  // Only some fields of this entry are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  cand_t    win;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     fire;
  logic     to_ins;
  logic     rel_fire[2];
  release_t rel_data[2];

  always_comb begin
    win = ({$bits(cand_t) {source_sel[SEL_SLOW]}} & slow_i.cand) |
        ({$bits(cand_t) {source_sel[SEL_CHAIN]}} & chain_i.cand) |
        ({$bits(cand_t) {source_sel[SEL_DIRECT0]}} & direct_i[0].cand) |
        ({$bits(cand_t) {source_sel[SEL_DIRECT1]}} & direct_i[1].cand);
  end

  // Release of each source, built before the choice
  release_t     source_rel    [SOURCES];
  source_mask_t source_insert;

  // Only some fields of the candidate are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic release_t record_release(cand_t cand, outcome_t record, logic record_bad,
                                              context_t context_entry, logic context_bad);
    rec_status_e synth_status;
    synth_status = context_bad ? REC_DROP_FLUSH : REC_DROP_TIMEOUT;
    if (cand.flush) begin
      if (!cand.synth && !record_bad) begin
        return drop_release(record.handle, record.length, REC_DROP_FLUSH, cand.cls);
      end
      return drop_release(context_entry.handle, context_entry.length, REC_DROP_FLUSH, cand.cls);
    end
    if (cand.synth) begin
      return drop_release(context_entry.handle, context_entry.length, synth_status, cand.cls);
    end
    return outcome_release(record, cand.cls);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    logic slow_half;
    logic chain_half;
    slow_half = slow_i.cand.thread[THREAD_W-1];
    chain_half = chain_i.cand.thread[THREAD_W-1];
    source_rel[SEL_SLOW] = record_release(
      slow_i.cand,
      outcome_unpack(
        BUILD, OUTCOME_W'(record_rdata_i[slow_half])
      ),
      record_perr_i[slow_half],
      context_rdata_i,
      context_perr_i
    );
    source_rel[SEL_CHAIN] = record_release(
      chain_i.cand,
      outcome_unpack(
        BUILD, OUTCOME_W'(record_rdata_i[chain_half])
      ),
      record_perr_i[chain_half],
      context_rdata_i,
      context_perr_i
    );
    source_rel[SEL_DIRECT0] = outcome_release(direct_i[0].outcome, direct_i[0].cand.cls);
    source_rel[SEL_DIRECT1] = outcome_release(direct_i[1].outcome, direct_i[1].cand.cls);
    source_insert[SEL_SLOW] = slow_to_ins;
    source_insert[SEL_CHAIN] = 1'b0;
    for (int port = 0; port < 2; port++) begin
      source_insert[SEL_DIRECT0+port] = direct_i[port].cand.retag && direct_i[port].older &&
          !direct_i[port].cand.flush;
    end
  end

  assign fire        = source_sel != '0;
  assign to_ins      = |(source_sel & source_insert);
  assign rel_fire[0] = |(source_sel & ~source_insert);
  assign rel_fire[1] = source_sel[SEL_SLOW] && slow_i.cand.expiry && pair_ok;

  // Release contents. Without a source the first release is all zeros.
  always_comb begin
    outcome_t record_pair;
    record_pair = outcome_unpack(BUILD, OUTCOME_W'(record_rdata_i[slow_i.pair_thread[THREAD_W-1]]));
    rel_data[0] = '0;
    for (int k = 0; k < SOURCES; k++) begin
      rel_data[0] = rel_data[0] | ({$bits(release_t) {source_sel[k]}} & source_rel[k]);
    end
    rel_data[1] = outcome_release(record_pair, slow_i.pair_cls);
  end

  // Successor of each possible last thread, looked up from flops in parallel
  thread_ref_t next_of_slow;
  thread_ref_t next_of_chain;
  thread_ref_t next_of_direct[2];
  thread_ref_t next_after;

  // Only some fields of this entry are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t slow_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    thread_ref_t next_of_cand;
    thread_ref_t next_of_pair;
    slow_entry     = '0;
    next_of_cand   = '0;
    next_of_pair   = '0;
    next_of_chain  = '0;
    next_of_direct = '{default: '0};
    for (int t = 0; t < NUM_THREADS; t++) begin
      thread_ref_t next;
      next.valid  = table_i[t].next_valid;
      next.thread = table_i[t].next;
      if (slow_onehot_i[t]) begin
        slow_entry   = slow_entry | table_i[t];
        next_of_cand = next_of_cand | next;
      end
      if (pair_onehot_i[t]) next_of_pair = next_of_pair | next;
      if (chain_onehot_i[t]) next_of_chain = next_of_chain | next;
      for (int port = 0; port < 2; port++) begin
        if (direct_onehot_i[port][t]) next_of_direct[port] = next_of_direct[port] | next;
      end
    end
    next_of_slow = pair_ok ? next_of_pair : next_of_cand;
    slot_next_o[0] = next_of_cand;
    slot_next_o[1] = next_of_pair;
    slot_next_o[2] = next_of_chain;
    slot_next_o[3] = next_of_direct[0];
    slot_next_o[4] = next_of_direct[1];
    next_after = ({$bits(thread_ref_t) {source_sel[SEL_SLOW]}} & next_of_slow) |
        ({$bits(thread_ref_t) {source_sel[SEL_CHAIN]}} & next_of_chain) |
        ({$bits(thread_ref_t) {source_sel[SEL_DIRECT0]}} & next_of_direct[0]) |
        ({$bits(thread_ref_t) {source_sel[SEL_DIRECT1]}} & next_of_direct[1]);
  end

  assign slot_next_sel_o[0] = source_sel[SEL_SLOW] && !pair_ok;
  assign slot_next_sel_o[1] = source_sel[SEL_SLOW] && pair_ok;
  assign slot_next_sel_o[2] = source_sel[SEL_CHAIN];
  assign slot_next_sel_o[3] = source_sel[SEL_DIRECT0];
  assign slot_next_sel_o[4] = source_sel[SEL_DIRECT1];

  // Flush candidates come only through the shared path, so the flush outcomes of the commit
  // are looked up from the shared-path register rather than from the winner, whose thread is
  // known only once the source is chosen.
  logic slow_fire;
  logic flush_fire;

  assign slow_fire  = source_sel[SEL_SLOW];
  assign flush_fire = slow_fire && slow_i.cand.flush;

  // Table updates of the commit
  always_comb begin
    unlink_o[0].valid      = fire;
    unlink_o[0].thread     = win.thread;
    unlink_o[0].keep_retag = to_ins;
    unlink_o[1].valid      = rel_fire[1];
    unlink_o[1].thread     = slow_i.pair_thread;
    unlink_o[1].keep_retag = 1'b0;
    head_o.valid           = fire && next_after.valid;
    head_o.thread          = next_after.thread;
    revoke_o.valid         = flush_fire && (slow_entry.state == THR_RUNNING);
    revoke_o.thread        = slow_i.cand.thread;
  end

  assign flush_done_o.valid = flush_fire;
  assign flush_done_o.thread = slow_i.cand.thread;
  assign flush_next_o = head_o;

  assign insert_start_o = to_ins;
  assign insert_thread_o = win.thread;
  assign insert_domain_o = win.retag_domain;
  assign insert_stamp_o = win.stamp;

  assign retag_count_o = fire && win.retag && !win.flush;

  // Table updates as thread masks. The thread and the successor of every source are decoded
  // from flops and the table before the source is known, so that behind the source choice,
  // which waits for the record parity, each thread needs only an AND-OR of its own bits. The
  // order of the sources is that of slot_next_o.
  thread_mask_t       source_onehot[5];
  thread_mask_t       next_onehot  [5];
  logic               source_to_ins[5];
  logic               source_unpark[5];
  thread_mask_t       skid_onehot  [2];
  logic         [4:0] slot_sel;
  logic               pair_sel;

  always_comb begin
    logic direct_to_insert[2];
    logic direct_unpark   [2];
    logic slow_unpark;
    for (int port = 0; port < 2; port++) begin
      direct_to_insert[port] = direct_i[port].cand.retag && direct_i[port].older &&
          !direct_i[port].cand.flush;
      direct_unpark[port] = direct_i[port].cand.retag && !direct_to_insert[port] &&
          !direct_i[port].cand.flush;
    end
    slow_unpark = (slow_i.cand.retag && !slow_to_ins && !slow_i.cand.flush) ||
        (slow_i.cand.flush && entry_pending(slow_entry));
    source_onehot = '{
        slow_onehot_i,
        slow_onehot_i,
        chain_onehot_i,
        direct_onehot_i[0],
        direct_onehot_i[1]
    };
    source_to_ins = '{slow_to_ins, slow_to_ins, 1'b0, direct_to_insert[0], direct_to_insert[1]};
    source_unpark = '{
        slow_unpark,
        slow_unpark,
        chain_i.cand.retag && !chain_i.cand.flush,
        direct_unpark[0],
        direct_unpark[1]
    };
    for (int k = 0; k < 5; k++) begin
      next_onehot[k] = slot_next_o[k].valid ? thread_onehot(slot_next_o[k].thread) : '0;
    end
    for (int slot = 0; slot < 2; slot++) begin
      skid_onehot[slot] = thread_onehot(skid_thread_q[slot]);
    end
  end

  assign slot_sel = slot_next_sel_o;
  assign pair_sel = slot_sel[1] && slow_i.cand.expiry;

  // Late AND-OR per thread. The threads taken by each source are formed once and shared by
  // the unlink, the re-tag flag and the retirement, so that a source select drives only one
  // gate per thread for these and one for the head.
  always_comb begin
    thread_mask_t taken       [4];
    thread_mask_t pair_taken;
    thread_mask_t released;
    thread_mask_t skid_retire;
    logic         slot_unpark;
    pair_taken = pair_sel ? pair_onehot_i : '0;
    unlink_mask_o = pair_taken;
    released = (pair_sel && !source_to_ins[1]) ? pair_onehot_i : '0;
    slot_unpark = 1'b0;
    for (int k = 0; k < 4; k++) begin
      taken[k] = {NUM_THREADS{source_sel[k]}} & source_onehot[k+1];
      unlink_mask_o = unlink_mask_o | taken[k];
      if (!source_to_ins[k+1]) released = released | taken[k];
      slot_unpark = slot_unpark || (source_sel[k] && source_unpark[k+1]);
    end
    retag_clear_o = released | pair_taken;
    head_mask_o   = '0;
    for (int k = 0; k < 5; k++) begin
      head_mask_o = head_mask_o | ({NUM_THREADS{slot_sel[k]}} & next_onehot[k]);
    end
    skid_retire = '0;
    if (skid_valid_q[0]) begin
      skid_retire = skid_onehot[0] | (skid_valid_q[1] ? skid_onehot[1] : '0);
    end
    retire_mask_o = '0;
    if (rel_ready_i) retire_mask_o = skid_busy ? skid_retire : released;
    unpark_o = slot_unpark || insert_done_i;
  end

  // Held-back heads are parked unless a pending re-tag went away since their query
  always_comb begin
    park_o = '0;
    if (!unpark_q && !unpark_o) begin
      for (int port = 0; port < 2; port++) begin
        if (direct_i[port].cand.valid && direct_i[port].blocked) begin
          park_o[direct_i[port].cand.thread] = 1'b1;
        end
      end
      if (slow_i.cand.valid && slow_i.blocked) begin
        park_o[slow_i.cand.thread] = 1'b1;
      end
    end
  end

  // Record parity error of a head asks for a flush of its domain
  always_comb begin
    flush_req_o = '0;
    if (chain_i.cand.valid && chain_bad && !domain_held(
            hold_insert_i, hold_flush_i, chain_i.cand.domain
        )) begin
      flush_req_o.valid  = 1'b1;
      flush_req_o.domain = chain_i.cand.domain;
      flush_req_o.thread = chain_i.cand.thread;
    end else if (slow_i.cand.valid && slow_bad && !slow_i.blocked && !domain_held(
            hold_insert_i, hold_flush_i, slow_i.cand.domain
        )) begin
      flush_req_o.valid  = 1'b1;
      flush_req_o.domain = slow_i.cand.domain;
      flush_req_o.thread = slow_i.cand.thread;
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

  // The release handed over, for the checks of the masks
  thread_ref_t retire[2];

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      retire[slot].valid = handshake && rel_valid_o[slot];
      retire[slot].thread = skid_busy ? skid_thread_q[slot] : ((slot == 0) ? win.thread :
                                                                            slow_i.pair_thread);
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
      slow_first_q     <= 1'b0;
      unpark_q         <= 1'b0;
      skid_valid_q     <= '0;
      skid_rel_q[0]    <= '0;
      skid_rel_q[1]    <= '0;
      skid_thread_q[0] <= '0;
      skid_thread_q[1] <= '0;
      revoke_end_q     <= '0;
    end else begin
      unpark_q <= unpark_o;
      if (source_sel[SEL_SLOW]) begin
        slow_first_q <= 1'b0;
      end else if (slow_ok) begin
        slow_first_q <= 1'b1;
      end
      if (skid_busy) begin
        if (rel_ready_i) skid_valid_q <= '0;
      end else if (rel_fire[0] && !rel_ready_i) begin
        skid_valid_q <= {rel_fire[1], rel_fire[0]};
      end
      // The data follow every slot while the skid is free, so only the two valid bits wait
      // for the parity check. They are read only while a valid bit is set.
      if (!skid_busy) begin
        skid_rel_q       <= rel_data;
        skid_thread_q[0] <= win.thread;
        skid_thread_q[1] <= slow_i.pair_thread;
      end
      revoke_end_q.valid  <= revoke_o.valid;
      revoke_end_q.kind   <= END_REVOKE;
      revoke_end_q.thread <= revoke_o.thread;
    end
  end

  assign revoke_end_o = revoke_end_q;
  assign source_o = source;
  assign direct_ok_o = direct_ok;
  assign slow_lost_o = slow_ok && !slow_i.cand.expiry && !slow_i.cand.flush && !source_sel[SEL_SLOW];
  assign pair_ok_o = pair_ok;

  // An expiry goes first, so it misses the slot only behind a full skid or a held domain. It is
  // not kept when its query holds it back or its domain is flushed, because the flush takes it.
  assign expiry_lost_o = slow_i.cand.valid && slow_i.cand.expiry && !slow_i.blocked &&
      !(hold_flush_i.valid && (hold_flush_i.domain == slow_i.cand.domain)) &&
      (skid_busy || (hold_insert_i.valid && (hold_insert_i.domain == slow_i.cand.domain)));
  assign slow_first_o = slow_first_q;
  assign skid_busy_o = skid_busy;

  logic [2*$bits(release_t)+1:0] rel_bundle;

  assign rel_bundle = {rel_valid_o, rel_o[0], rel_o[1]};

  `ADC_HANDSHAKE(ReleaseHold, rel_valid_o[0], rel_ready_i, rel_bundle)

  // Skid data, loaded in every free cycle, hold the slot that filled the skid until it leaves.
  // The second release is compared only when it is valid, as the pair's record may be unknown.
  logic [$bits(release_t)+THREAD_W-1:0] skid_first;
  logic [$bits(release_t)+THREAD_W-1:0] skid_second;
  logic [$bits(release_t)+THREAD_W-1:0] slot_first;
  logic [$bits(release_t)+THREAD_W-1:0] slot_second;
  logic                                 skid_fill;

  assign skid_first  = {skid_rel_q[0], skid_thread_q[0]};
  assign skid_second = {skid_rel_q[1], skid_thread_q[1]};
  assign slot_first  = {rel_data[0], win.thread};
  assign slot_second = {rel_data[1], slow_i.pair_thread};
  assign skid_fill   = !skid_busy && rel_fire[0] && !rel_ready_i;

  `ADC_ASSERT(SkidTakesSlot, skid_fill |=> (skid_busy && (skid_first == $past(slot_first))))
  `ADC_ASSERT(SkidTakesPair, (skid_fill && rel_fire[1]) |=> (skid_second == $past(slot_second)))
  `ADC_ASSERT(SkidDataHeld, (skid_busy && !rel_ready_i) |=> $stable({skid_first, skid_second}))
  `ADC_NEVER(SkidSecondAlone, skid_valid_q == 2'b10)
  `ADC_NEVER(SecondWithoutFirst, rel_valid_o[1] && !rel_valid_o[0])
  `ADC_ASSERT(
      CommitFinishedHead,
      fire |-> (table_i[win.thread].linked && table_i[win.thread].head && ((table_i[win.thread].state == THR_DONE) || (table_i[win.thread].state == THR_QUAR) || win.flush)))
  `ADC_ASSERT(
      PairIsSuccessor,
      rel_fire[1] |-> (table_i[win.thread].next_valid && (table_i[win.thread].next == slow_i.pair_thread) && (table_i[slow_i.pair_thread].state == THR_DONE)))
  `ADC_NEVER(FlushNotShared, fire && win.flush && !slow_fire)
  `ADC_ASSERT(ExpiryIsSynth, (fire && win.expiry) |-> (table_i[win.thread].state == THR_QUAR))
  `ADC_KNOWN(ReleaseKnown, rel_valid_o[0], rel_o[0])
  `ADC_COVER(CoverPair, rel_fire[1])
  `ADC_COVER(CoverChainLimit, chain_ok && !chain_go)
  `ADC_ASSERT(
      ExpiryLostExact,
      expiry_lost_o == (slow_i.cand.valid && slow_i.cand.expiry && !slow_i.blocked && (source != SRC_SLOW) && !(hold_flush_i.valid && (hold_flush_i.domain == slow_i.cand.domain))))
  // The pick by parity gives the plain priority of the sources
`ifndef SYNTHESIS
  source_e source_plain;

  always_comb begin
    source_plain = SRC_NONE;
    if (skid_busy) begin
      source_plain = SRC_NONE;
    end else if (slow_ok && slow_i.cand.expiry) begin
      source_plain = SRC_SLOW;
    end else if (slow_ahead) begin
      source_plain = SRC_SLOW;
    end else if (chain_go) begin
      source_plain = SRC_CHAIN;
    end else if (slow_ok && slow_first_q) begin
      source_plain = SRC_SLOW;
    end else if (direct_ok[0]) begin
      source_plain = SRC_DIRECT0;
    end else if (direct_ok[1]) begin
      source_plain = SRC_DIRECT1;
    end else if (slow_ok) begin
      source_plain = SRC_SLOW;
    end
  end
`endif

  `ADC_NEVER(SourcePick, !$onehot0(source_sel) || (source != source_plain))
  `ADC_NEVER(AheadLost, slow_lost_o && (slow_i.retry || retry_wait_i) && !skid_busy)
  `ADC_COVER(CoverRetryCommit, (source == SRC_SLOW) && slow_i.retry)
  `ADC_COVER(CoverAheadOfChain, slow_ahead && chain_ok && !slow_i.retry)
  `ADC_COVER(CoverSkid, rel_fire[0] && !rel_ready_i)
  `ADC_COVER(CoverInsert, to_ins)
  `ADC_NEVER(InsertIntoExpiry, to_ins && expiry_guarded(hold_expiry_i, win.retag_domain))
  `ADC_NEVER(
      InsertBesideExpiry,
      to_ins && slow_i.cand.valid && slow_i.cand.expiry && !slow_i.blocked && (win.retag_domain == slow_i.cand.domain))
  `ADC_COVER(CoverInsertWaitsForExpiry,
             direct_i[0].cand.valid && direct_to_ins[0] && insert_ready_i && expiry_guarded(
             hold_expiry_i, direct_i[0].cand.retag_domain))

  // Every mask equals the decode of the thread it stands for
  function automatic thread_mask_t ref_onehot(logic valid, thread_t thread);
    return valid ? thread_onehot(thread) : '0;
  endfunction

  thread_mask_t unlink_decoded;
  thread_mask_t retag_clear_decoded;
  thread_mask_t retire_decoded;
  logic         unpark_by_winner;

  always_comb begin
    unlink_decoded = '0;
    retag_clear_decoded = '0;
    retire_decoded = '0;
    for (int slot = 0; slot < 2; slot++) begin
      unlink_decoded = unlink_decoded | ref_onehot(unlink_o[slot].valid, unlink_o[slot].thread);
      retag_clear_decoded = retag_clear_decoded |
          ref_onehot(unlink_o[slot].valid && !unlink_o[slot].keep_retag, unlink_o[slot].thread);
      retire_decoded = retire_decoded | ref_onehot(retire[slot].valid, retire[slot].thread);
    end
  end

  always_comb begin
    unpark_by_winner = (fire && win.retag && !to_ins && !win.flush) || insert_done_i;
    if (flush_fire && entry_pending(slow_entry)) unpark_by_winner = 1'b1;
  end

  `ADC_ASSERT(UnlinkMask, unlink_mask_o == unlink_decoded)
  `ADC_ASSERT(RetagClearMask, retag_clear_o == retag_clear_decoded)
  `ADC_ASSERT(HeadMask, head_mask_o == ref_onehot(head_o.valid, head_o.thread))
  `ADC_ASSERT(RetireMask, retire_mask_o == retire_decoded)
  `ADC_ASSERT(UnparkBySource, unpark_o == unpark_by_winner)

endmodule
