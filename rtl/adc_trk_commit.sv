// Commit of the release engine. Each cycle the slot goes to one candidate of the expiry pair,
// a retried shared-path candidate, the chain, the direct registers or the shared path, as
// chosen in adc_trk_slot. We build the release from the completion register or the RAM data,
// hand the list update to the thread table, and keep a slot that the enqueue arbiter is not
// ready for in a two-release skid.
module adc_trk_commit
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

    // Every first release the slot can offer, by source with none first, and the pick
    output logic     [       1:0] offer_valid_o[OFFERS],
    output release_t              offer_o      [OFFERS],
    output logic     [OFFERS-1:0] offer_pick_o,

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
  logic              unpark_q;
  logic        [1:0] skid_valid_q;
  release_t          skid_rel_q   [2];
  thread_t           skid_thread_q[2];
  thread_end_t       revoke_end_q;

  // Copies of the source for each group of its consumers. A wide mux takes one copy per run
  // of COPY_BITS bits, and the thread masks one per group of MASK_THREADS threads.
  localparam int unsigned SOURCES = 4;
  localparam int unsigned SEL_SLOW = 0;
  localparam int unsigned SEL_CHAIN = 1;
  localparam int unsigned SEL_DIRECT0 = 2;
  localparam int unsigned SEL_DIRECT1 = 3;
  localparam int unsigned COPY_BITS = 30;
  localparam int unsigned MASK_THREADS = (NUM_THREADS < 16) ? NUM_THREADS : 16;
  localparam int unsigned MASK_GROUPS = NUM_THREADS / MASK_THREADS;
  localparam int unsigned WIN_COPIES = ($bits(cand_t) + COPY_BITS - 1) / COPY_BITS;
  localparam int unsigned REL_COPIES = ($bits(release_t) + COPY_BITS - 1) / COPY_BITS;
  localparam int unsigned COPY_CONTROL = 0;
  localparam int unsigned COPY_SOURCE = 1;
  localparam int unsigned COPY_NEXT = 2;
  localparam int unsigned COPY_OFFER = 3;
  localparam int unsigned COPY_WIN = 4;
  localparam int unsigned COPY_REL = COPY_WIN + WIN_COPIES;
  localparam int unsigned COPY_MASK = COPY_REL + REL_COPIES;
  localparam int unsigned SELECT_COPIES = COPY_MASK + MASK_GROUPS;
  localparam int unsigned SLOT_NEXT = 0;
  localparam int unsigned SLOT_MASK = 1;
  localparam int unsigned SLOT_COPIES = SLOT_MASK + MASK_GROUPS;

  typedef logic [SOURCES-1:0] source_mask_t;

  // Choice of the slot
  logic               direct_ok   [            2];
  logic               slow_ok;
  logic               slow_to_ins;
  logic               slow_bad;
  logic               chain_bad;
  logic               pair_ok;
  logic               slow_first;
  logic               skid_busy;
  source_mask_t       select      [SELECT_COPIES];
  logic         [4:0] slot_copy   [  SLOT_COPIES];
  source_mask_t       control;
  source_e            source;

  assign skid_busy = skid_valid_q != 2'b00;

  adc_trk_slot #(
      .SELECT_COPIES(SELECT_COPIES),
      .SLOT_COPIES  (SLOT_COPIES)
  ) u_slot (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .direct_i      (direct_i),
      .slow_i        (slow_i),
      .chain_i       (chain_i),
      .retry_wait_i  (retry_wait_i),
      .skid_busy_i   (skid_busy),
      .hold_insert_i (hold_insert_i),
      .hold_flush_i  (hold_flush_i),
      .hold_expiry_i (hold_expiry_i),
      .insert_ready_i(insert_ready_i),
      .record_perr_i (record_perr_i),
      .direct_ok_o   (direct_ok),
      .slow_ok_o     (slow_ok),
      .slow_to_ins_o (slow_to_ins),
      .slow_bad_o    (slow_bad),
      .chain_bad_o   (chain_bad),
      .pair_ok_o     (pair_ok),
      .slow_first_o  (slow_first),
      .select_o      (select),
      .slot_o        (slot_copy)
  );

  assign control = select[COPY_CONTROL];

  always_comb begin
    source = SRC_NONE;
    if (select[COPY_SOURCE][SEL_SLOW]) source = SRC_SLOW;
    if (select[COPY_SOURCE][SEL_CHAIN]) source = SRC_CHAIN;
    if (select[COPY_SOURCE][SEL_DIRECT0]) source = SRC_DIRECT0;
    if (select[COPY_SOURCE][SEL_DIRECT1]) source = SRC_DIRECT1;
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
    logic [$bits(cand_t)-1:0] cand_bits[SOURCES];
    logic [$bits(cand_t)-1:0] win_bits;
    cand_bits = '{slow_i.cand, chain_i.cand, direct_i[0].cand, direct_i[1].cand};
    for (int b = 0; b < $bits(cand_t); b++) begin
      source_mask_t by_source;
      for (int k = 0; k < SOURCES; k++) by_source[k] = cand_bits[k][b];
      win_bits[b] = |(select[COPY_WIN+b/COPY_BITS] & by_source);
    end
    win = cand_t'(win_bits);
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

  assign fire        = control != '0;
  assign to_ins      = |(control & source_insert);
  assign rel_fire[0] = |(control & ~source_insert);
  assign rel_fire[1] = control[SEL_SLOW] && slow_i.cand.expiry && pair_ok;

  // Release contents. Without a source the first release is all zeros.
  always_comb begin
    logic     [$bits(release_t)-1:0] rel_bits;
    outcome_t                        record_pair;
    record_pair = outcome_unpack(BUILD, OUTCOME_W'(record_rdata_i[slow_i.pair_thread[THREAD_W-1]]));
    for (int b = 0; b < $bits(release_t); b++) begin
      source_mask_t by_source;
      for (int k = 0; k < SOURCES; k++) by_source[k] = source_rel[k][b];
      rel_bits[b] = |(select[COPY_REL+b/COPY_BITS] & by_source);
    end
    rel_data[0] = release_t'(rel_bits);
    rel_data[1] = outcome_release(record_pair, slow_i.pair_cls);
  end

  // Offers to the enqueue arbiter: the first release of every source, behind what the port
  // shows without a slot. The enqueue works out its next state for each of them and takes
  // the pick, on a copy of its own, last.
  always_comb begin
    offer_valid_o[0] = skid_busy ? skid_valid_q : 2'b00;
    offer_o[0] = skid_busy ? skid_rel_q[0] : '0;
    for (int k = 0; k < SOURCES; k++) begin
      offer_valid_o[k+1] = {(k == SEL_SLOW) && slow_i.cand.expiry && pair_ok, !source_insert[k]};
      offer_o[k+1] = source_rel[k];
    end
    offer_pick_o = {select[COPY_OFFER], select[COPY_OFFER] == '0};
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
    next_after = ({$bits(thread_ref_t) {select[COPY_NEXT][SEL_SLOW]}} & next_of_slow) |
        ({$bits(thread_ref_t) {select[COPY_NEXT][SEL_CHAIN]}} & next_of_chain) |
        ({$bits(thread_ref_t) {select[COPY_NEXT][SEL_DIRECT0]}} & next_of_direct[0]) |
        ({$bits(thread_ref_t) {select[COPY_NEXT][SEL_DIRECT1]}} & next_of_direct[1]);
  end

  assign slot_next_sel_o = slot_copy[SLOT_NEXT];

  // Flush candidates come only through the shared path, so the flush outcomes of the commit
  // are looked up from the shared-path register rather than from the winner, whose thread is
  // known only once the source is chosen.
  logic slow_fire;
  logic flush_fire;

  assign slow_fire  = control[SEL_SLOW];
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
  thread_mask_t source_onehot[5];
  thread_mask_t next_onehot  [5];
  logic         source_to_ins[5];
  logic         source_unpark[5];
  thread_mask_t skid_onehot  [2];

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

  // Late AND-OR per thread, on the copy of the thread's group. The threads taken by each
  // source are formed once and shared by the unlink, the re-tag flag and the retirement.
  always_comb begin
    thread_mask_t pair_taken;
    thread_mask_t released;
    thread_mask_t skid_retire;
    logic         slot_unpark;
    for (int t = 0; t < NUM_THREADS; t++) begin
      source_mask_t       group_select;
      logic         [4:0] group_slot;
      logic               pair_sel;
      group_select = select[COPY_MASK+t/MASK_THREADS];
      group_slot = slot_copy[SLOT_MASK+t/MASK_THREADS];
      pair_sel = group_slot[1] && slow_i.cand.expiry;
      pair_taken[t] = pair_sel && pair_onehot_i[t];
      unlink_mask_o[t] = pair_taken[t];
      released[t] = pair_sel && !source_to_ins[1] && pair_onehot_i[t];
      for (int k = 0; k < SOURCES; k++) begin
        logic taken;
        taken = group_select[k] && source_onehot[k+1][t];
        unlink_mask_o[t] = unlink_mask_o[t] || taken;
        if (!source_to_ins[k+1]) released[t] = released[t] || taken;
      end
      head_mask_o[t] = 1'b0;
      for (int k = 0; k < 5; k++) begin
        head_mask_o[t] = head_mask_o[t] || (group_slot[k] && next_onehot[k][t]);
      end
    end
    retag_clear_o = released | pair_taken;
    slot_unpark   = 1'b0;
    for (int k = 0; k < SOURCES; k++) begin
      slot_unpark = slot_unpark || (control[k] && source_unpark[k+1]);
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
      unpark_q         <= 1'b0;
      skid_valid_q     <= '0;
      skid_rel_q[0]    <= '0;
      skid_rel_q[1]    <= '0;
      skid_thread_q[0] <= '0;
      skid_thread_q[1] <= '0;
      revoke_end_q     <= '0;
    end else begin
      unpark_q <= unpark_o;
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
  assign slow_lost_o = slow_ok && !slow_i.cand.expiry && !slow_i.cand.flush && !control[SEL_SLOW];
  assign pair_ok_o = pair_ok;

  // An expiry goes first, so it misses the slot only behind a full skid or a held domain. It is
  // not kept when its query holds it back or its domain is flushed, because the flush takes it.
  assign expiry_lost_o = slow_i.cand.valid && slow_i.cand.expiry && !slow_i.blocked &&
      !(hold_flush_i.valid && (hold_flush_i.domain == slow_i.cand.domain)) &&
      (skid_busy || (hold_insert_i.valid && (hold_insert_i.domain == slow_i.cand.domain)));
  assign slow_first_o = slow_first;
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
  `ADC_ASSERT(
      ExpiryLostExact,
      expiry_lost_o == (slow_i.cand.valid && slow_i.cand.expiry && !slow_i.blocked && (source != SRC_SLOW) && !(hold_flush_i.valid && (hold_flush_i.domain == slow_i.cand.domain))))
  // The enqueue's pick of the offers shows the releases as they are handed over
`ifndef SYNTHESIS
  logic     [1:0] offer_valid_picked;
  release_t       offer_picked;
  logic           insert_into_expiry;

  always_comb begin
    offer_valid_picked = '0;
    offer_picked = '0;
    for (int a = 0; a < OFFERS; a++) begin
      if (offer_pick_o[a]) begin
        offer_valid_picked = offer_valid_o[a];
        offer_picked = offer_o[a];
      end
    end
    insert_into_expiry = 1'b0;
    for (int k = 0; k < 3; k++) begin
      insert_into_expiry = insert_into_expiry ||
          (hold_expiry_i[k].valid && (hold_expiry_i[k].domain == win.retag_domain));
    end
  end
`endif

  `ADC_NEVER(OfferPickOnehot, !$onehot(offer_pick_o))
  `ADC_NEVER(OfferValid, offer_valid_picked != rel_valid_o)
  `ADC_NEVER(OfferRelease, rel_valid_o[0] && (offer_picked != rel_o[0]))
  `ADC_NEVER(AheadLost, slow_lost_o && (slow_i.retry || retry_wait_i) && !skid_busy)
  `ADC_COVER(CoverRetryCommit, (source == SRC_SLOW) && slow_i.retry)
  `ADC_COVER(CoverSkid, rel_fire[0] && !rel_ready_i)
  `ADC_COVER(CoverInsert, to_ins)
  `ADC_NEVER(InsertIntoExpiry, to_ins && insert_into_expiry)
  `ADC_NEVER(
      InsertBesideExpiry,
      to_ins && slow_i.cand.valid && slow_i.cand.expiry && !slow_i.blocked && (win.retag_domain == slow_i.cand.domain))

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
