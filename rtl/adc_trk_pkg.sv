// Internal types of the order tracker
package adc_trk_pkg;
  import adc_pkg::*;

  // Thread table entry
  typedef struct packed {
    thread_state_e state;
    logic          linked;
    domain_t       domain;
    stamp_t        stamp;
    class_e        cls;
    thread_t       next;
    logic          next_valid;
    stamp_t        succ_stamp;
    logic          head;
    logic          tail;
    logic          passed;
    logic          turn;
    logic          turn_pending;
    logic          retag;
    domain_t       retag_domain;
    logic          synth;
    logic          dropped;
    logic          freed;
    logic          parked;
  } entry_t;

  // Resolved outcome, as kept in the record RAM
  typedef struct packed {
    queue_list_t          queues;
    logic [NCOPIES_W-1:0] copies;
    rec_status_e          status;
    length_t              length;
    handle_t              handle;
  } outcome_t;

  localparam int unsigned OUTCOME_W = $bits(outcome_t);
  localparam int unsigned OUTCOME_SHORT_W = QUEUE_W + $bits(rec_status_e) + LENGTH_W + HANDLE_W;

  function automatic int unsigned record_width(build_e build);
    return (build == BUILD_EGRESS) ? OUTCOME_W : OUTCOME_SHORT_W;
  endfunction

  // The ingress build keeps one queue and no copy count
  function automatic logic [OUTCOME_W-1:0] outcome_pack(build_e build, outcome_t outcome);
    if (build == BUILD_EGRESS) begin
      return outcome;
    end
    return OUTCOME_W'({outcome.queues[0], outcome.status, outcome.length, outcome.handle});
  endfunction

  function automatic outcome_t outcome_unpack(build_e build, logic [OUTCOME_W-1:0] bits);
    outcome_t outcome;
    if (build == BUILD_EGRESS) begin
      return outcome_t'(bits);
    end
    outcome           = '0;
    outcome.handle    = bits[HANDLE_W-1:0];
    outcome.length    = bits[HANDLE_W+:LENGTH_W];
    outcome.status    = rec_status_e'(bits[HANDLE_W+LENGTH_W+:3]);
    outcome.queues[0] = bits[HANDLE_W+LENGTH_W+3+:QUEUE_W];
    outcome.copies    = NCOPIES_W'(1);
    return outcome;
  endfunction

  // Context RAM entry, written at the link
  typedef struct packed {
    length_t length;
    handle_t handle;
  } context_t;

  localparam int unsigned CONTEXT_W = $bits(context_t);

  // Domain table entry
  typedef struct packed {
    logic    valid;
    thread_t tail;
  } tail_entry_t;

  localparam int unsigned TAIL_W = $bits(tail_entry_t);

  typedef struct packed {
    logic    valid;
    thread_t thread;
  } thread_ref_t;

  typedef struct packed {
    logic    valid;
    domain_t domain;
  } hold_t;

  // New entry linked by the dispatch pipeline
  typedef struct packed {
    logic    valid;
    thread_t thread;
    domain_t domain;
    stamp_t  stamp;
    class_e  cls;
    logic    head;
    logic    turn;
    logic    has_tail;
    thread_t tail;
  } link_event_t;

  // Link between its check and its table write
  typedef struct packed {
    logic    valid;
    thread_t thread;
    domain_t domain;
    logic    head;
  } link_flight_t;

  // Completion classified in C1
  typedef struct packed {
    logic    accept;
    logic    late;
    thread_t thread;
    logic    retag;
    domain_t retag_domain;
  } cmp_event_t;

  // Thread leaving its list at a commit
  typedef struct packed {
    logic    valid;
    thread_t thread;
    logic    keep_retag;
  } unlink_t;

  // Re-tagged packet written into its new list
  typedef struct packed {
    logic    valid;
    thread_t thread;
    domain_t domain;
    thread_t next;
    logic    next_valid;
    stamp_t  succ_stamp;
    logic    head;
    logic    tail;
    logic    turn;
    logic    has_pred;
    thread_t pred;
    stamp_t  stamp;
    logic    has_old_head;
    thread_t old_head;
  } insert_event_t;

  typedef struct packed {
    logic        valid;
    domain_t     domain;
    tail_entry_t entry;
  } side_write_t;

  typedef struct packed {
    logic      valid;
    domain_t   domain;
    err_kind_e kind;
    thread_t   thread;
  } flush_req_t;

  // Packet that owns a list entry, for the release engine and the queries. Both read a few
  // fields of a whole entry.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic entry_finished(entry_t entry);
    return entry.linked && ((entry.state == THR_DONE) || (entry.state == THR_QUAR));
  endfunction

  function automatic logic entry_pending(entry_t entry);
    return (entry.state == THR_DONE) && entry.retag;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Release engine candidates
  localparam int unsigned CHAIN_INDEX_W = $clog2(CHAIN_LIMIT + 2);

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

  /* verilator lint_off UNUSEDSIGNAL */
  // Candidate of a table entry, as the mask and the chain take it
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
  /* verilator lint_on UNUSEDSIGNAL */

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
    logic    pair_refused;
    thread_t pair_thread;
    class_e  pair_cls;
    logic    retry;
  } slow_t;

  typedef struct packed {
    cand_t                    cand;
    logic [CHAIN_INDEX_W-1:0] index;
  } chain_t;

  // Re-tag of a thread, and a candidate's successor as the chain's query needs it
  typedef struct packed {
    logic    retag;
    domain_t target;
  } retag_view_t;

  typedef struct packed {
    stamp_t      stamp;
    retag_view_t view;
  } successor_t;

  function automatic logic domain_held(hold_t insert_hold, hold_t flush_hold, domain_t domain);
    return (insert_hold.valid && (insert_hold.domain == domain)) ||
           (flush_hold.valid && (flush_hold.domain == domain));
  endfunction

  // Successor of an entry as a thread reference. Only some fields of the entry are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic thread_ref_t entry_next(entry_t entry);
    thread_ref_t next;
    next.valid  = entry.next_valid;
    next.thread = entry.next;
    return next;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Index to one-hot
  function automatic thread_mask_t thread_onehot(thread_t thread);
    return thread_mask_t'(1) << thread;
  endfunction

  // One-hot to index
  function automatic thread_t onehot_index(thread_mask_t onehot);
    thread_t index;
    index = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (onehot[t]) begin
        index = index | thread_t'(t);
      end
    end
    return index;
  endfunction

endpackage
