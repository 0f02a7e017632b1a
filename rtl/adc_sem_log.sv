// Frees, parity resets, error events and counts of the semaphore unit
//
// Semaphores are freed by releases and by thread ends, and an entry that fails parity is reset,
// the lowest failing one per cycle. Revokes and parity failures wait in per-semaphore flags until
// their log entry leaves on the second error slot, which they share with release and skip errors.
module adc_sem_log
  import adc_pkg::*;
  import adc_sem_pkg::*;
(
    input logic clk_i,
    // The assertion macros also sample the reset, in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Table view
    input logic    [NUM_SEMS-1:0] owned_i,
    input thread_t                owner_i      [NUM_SEMS],
    input logic    [NUM_SEMS-1:0] parity_fail_i,

    // Thread ends applied in this cycle
    input thread_end_t end_i[END_SLOTS],

    // Semaphore freed by a release, one-hot, before the parity check of its entry
    input logic [NUM_SEMS-1:0] rel_free_i,

    // Grant performed in the previous cycle, and whether its sequence number failed parity now
    input logic    late_own_i,
    input sem_t    late_sem_i,
    input thread_t late_thread_i,
    input logic    seq_fail_i,

    // Frees and the parity reset, to the table
    output logic [NUM_SEMS-1:0] free_o,
    output logic                clear_valid_o,
    output sem_t                clear_sem_o,
    output logic [NUM_SEMS-1:0] clear_hot_o,

    // Entries waiting to be logged keep their semaphore from being granted
    output logic [NUM_SEMS-1:0] revoke_pend_o,

    // Error events of the checks, and a log entry that lost its slot
    input  err_event_t req_event_i,
    input  err_event_t rel_event_i,
    output logic       report_lost_o,

    output err_event_t err_o               [2],
    output logic       auto_release_count_o
);

  `include "adc_assert.svh"

  localparam int unsigned AUTO_W = 8;

  logic    [NUM_SEMS-1:0] seq_free;
  logic    [NUM_SEMS-1:0] late_mask;
  logic    [NUM_SEMS-1:0] end_free;
  logic    [NUM_SEMS-1:0] end_complete;
  logic    [NUM_SEMS-1:0] revoke_pend_q;
  logic    [NUM_SEMS-1:0] revoke_pend_d;
  thread_t                revoke_thread_q [NUM_SEMS];
  thread_t                revoke_thread_d [NUM_SEMS];
  logic    [NUM_SEMS-1:0] parity_log_q;
  logic    [NUM_SEMS-1:0] parity_log_d;
  logic    [  AUTO_W-1:0] auto_pend_q;
  logic    [  AUTO_W-1:0] auto_pend_d;
  logic    [  AUTO_W-1:0] auto_add;
  logic    [  AUTO_W-1:0] auto_add_q;
  logic    [  AUTO_W-1:0] auto_owed;

  // A GNT_OK grant whose number fails parity gives its semaphore back one cycle after the read,
  // and its thread never counts or revokes it. If the thread ends in the cycle of the read, the
  // end of that one semaphore is held back for a cycle until the read is known to be good.
  logic                   late_end;
  logic                   late_complete;
  logic                   seq_fail_q;
  logic                   seq_fail_own_q;
  sem_t                   seq_fail_sem_q;
  logic                   held_q;
  logic    [NUM_SEMS-1:0] held_hot_q;
  logic                   held_complete_q;
  sem_t                   held_sem_q;
  thread_t                held_thread_q;
  logic                   held_go;

  always_comb begin
    late_end      = 1'b0;
    late_complete = 1'b0;
    for (int i = 0; i < END_SLOTS; i++) begin
      if (end_i[i].valid && (end_i[i].thread == late_thread_i)) begin
        late_end      = late_own_i;
        late_complete = end_i[i].kind == END_COMPLETE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_fail_q      <= 1'b0;
      seq_fail_own_q  <= 1'b0;
      seq_fail_sem_q  <= '0;
      held_q          <= 1'b0;
      held_hot_q      <= '0;
      held_complete_q <= 1'b0;
      held_sem_q      <= '0;
      held_thread_q   <= '0;
    end else begin
      seq_fail_q      <= seq_fail_i;
      seq_fail_own_q  <= seq_fail_i && late_own_i;
      seq_fail_sem_q  <= late_sem_i;
      held_q          <= late_end;
      held_hot_q      <= late_mask;
      held_complete_q <= late_complete;
      held_sem_q      <= late_sem_i;
      held_thread_q   <= late_thread_i;
    end
  end

  assign seq_free  = seq_fail_own_q ? (NUM_SEMS'(1) << seq_fail_sem_q) : '0;
  assign late_mask = late_end ? (NUM_SEMS'(1) << late_sem_i) : '0;
  assign held_go   = held_q && !seq_fail_q && !parity_fail_i[held_sem_q];

  // Whether an end of this cycle frees a semaphore held by the thread as a completion, the
  // highest matching slot deciding as in end_complete
  function automatic logic completes(thread_t owner, thread_end_t ends[END_SLOTS]);
    logic [END_SLOTS-1:0] match;
    logic                 hit;
    for (int i = 0; i < END_SLOTS; i++) begin
      match[i] = ends[i].valid && (ends[i].thread == owner);
    end
    hit = 1'b0;
    for (int i = 0; i < END_SLOTS; i++) begin
      hit |= match[i] && (ends[i].kind == END_COMPLETE) && ((match >> (i + 1)) == '0);
    end
    return hit;
  endfunction

  // Held semaphores of ending threads
  always_comb begin
    end_free     = '0;
    end_complete = '0;
    for (int s = 0; s < NUM_SEMS; s++) begin
      for (int i = 0; i < END_SLOTS; i++) begin
        if (end_i[i].valid && owned_i[s] && !parity_fail_i[s] && !seq_free[s] && !late_mask[s]
            && (owner_i[s] == end_i[i].thread)) begin
          end_free[s]     = 1'b1;
          end_complete[s] = end_i[i].kind == END_COMPLETE;
        end
      end
    end
  end

  // The count of a cycle is added to the pulses still owed in the next cycle, so that no adder
  // lies behind the count. The pulses are the same as with the sum taken at once.
  assign auto_owed = auto_pend_q + auto_add_q;

  // Completions counted. Each event is taken from the end slots directly, with the highest
  // matching slot deciding as in end_complete. The semaphore of last cycle's grant is left out
  // by its registered index alone, because its owner is then the granted thread, so an end
  // that would count it also holds it back for the read.
  localparam int unsigned EVENTS = NUM_SEMS + 1;
  localparam int unsigned LEVELS = $clog2(EVENTS);

  logic [NUM_SEMS-1:0] late_hot;
  logic [  EVENTS-1:0] count_event;

  assign late_hot = late_own_i ? (NUM_SEMS'(1) << late_sem_i) : '0;

  always_comb begin
    for (int s = 0; s < NUM_SEMS; s++) begin
      count_event[s] = owned_i[s] && !parity_fail_i[s] && !seq_free[s] && !late_hot[s] &&
          completes(owner_i[s], end_i);
    end
    count_event[NUM_SEMS] = held_go && held_complete_q;
  end

  // Balanced sum, pairs added level by level
  logic [AUTO_W-1:0] count_sum[LEVELS+1][1<<LEVELS];

  always_comb begin
    for (int i = 0; i < (1 << LEVELS); i++) begin
      count_sum[0][i] = i < int'(EVENTS) ? AUTO_W'(count_event[i]) : '0;
    end
    for (int level = 1; level <= int'(LEVELS); level++) begin
      for (int i = 0; i < (1 << LEVELS); i++) begin
        count_sum[level][i] = '0;
      end
      for (int i = 0; i < (1 << (int'(LEVELS) - level)); i++) begin
        count_sum[level][i] = count_sum[level-1][2*i] + count_sum[level-1][2*i+1];
      end
    end
  end

  assign auto_add = count_sum[LEVELS][0];

  assign free_o   = (end_free | seq_free | held_hot_q | rel_free_i) & ~parity_fail_i;

  // One parity or revoke entry per cycle, lowest semaphore first, parity before revoke. It uses
  // slot 1 in a cycle without a release or skip error, because the request path is too late to
  // decide on.
  logic       report_valid;
  logic       report_slot1;
  err_event_t report_event;
  err_event_t err_d         [2];
  err_event_t err_q         [2];

  // Whether a parity entry waits, kept as a register beside parity_log_q. The OR over the log was
  // the head of the slow path into slot 1, so the choice between the two kinds now starts from
  // these flags. The report select has one copy and the log update another, to split the load.
  logic       parity_wait_q;
  logic       parity_wait_d;
  logic       parity_take_q;

  // Lowest set flag and its index, found by pairs from the leaves up
  function automatic logic [SEM_W:0] lowest_sem(logic [NUM_SEMS-1:0] flags);
    localparam int unsigned WIDTH = 1 << SEM_W;
    logic [WIDTH-1:0] found;
    sem_t index[WIDTH];
    found = WIDTH'(flags);
    for (int i = 0; i < int'(WIDTH); i++) begin
      index[i] = '0;
    end
    for (int level = 0; level < int'(SEM_W); level++) begin
      for (int i = 0; i < int'(WIDTH >> (level + 1)); i++) begin
        if (found[2*i]) begin
          index[i] = index[2*i];
        end else begin
          index[i] = index[2*i+1];
          index[i][level] = 1'b1;
        end
        found[i] = found[2*i] || found[2*i+1];
      end
    end
    return {found[0], index[0]};
  endfunction

  // Positions above a set flag, in log2 levels
  function automatic logic [NUM_SEMS-1:0] above_set(logic [NUM_SEMS-1:0] flags);
    logic [NUM_SEMS-1:0] acc;
    acc = flags;
    for (int shift = 1; shift < int'(NUM_SEMS); shift = shift * 2) begin
      acc = acc | (acc << shift);
    end
    return acc << 1;
  endfunction

  // Lowest failing entry is reset. It is found by the tree and also given one-hot, which the
  // table takes for the entry itself and for its nodes, because a compare of the index on every
  // entry does not fit behind the parity trees. Every stage of the one-hot form's prefix OR is
  // kept, because synthesis otherwise turned it into a chain of gates.
  logic [SEM_W:0]               clear_first;
  (* keep *)logic [SEM_W:0][NUM_SEMS-1:0] fail_prefix;

  assign fail_prefix[0] = parity_fail_i;
  for (genvar stage = 0; stage < int'(SEM_W); stage++) begin : g_fail_prefix
    assign fail_prefix[stage+1] = fail_prefix[stage] | (fail_prefix[stage] << (2 ** stage));
  end

  assign clear_first   = lowest_sem(parity_fail_i);
  assign clear_valid_o = clear_first[SEM_W];
  assign clear_sem_o   = clear_first[SEM_W-1:0];
  assign clear_hot_o   = parity_fail_i & ~(fail_prefix[SEM_W] << 1);

  logic       [     SEM_W:0] parity_first;
  logic       [     SEM_W:0] revoke_first;
  (* keep *)
  logic       [NUM_SEMS-1:0] parity_hot;
  (* keep *)
  logic       [NUM_SEMS-1:0] revoke_hot;
  logic                      parity_rest;
  err_event_t                parity_event;
  err_event_t                revoke_event;

  // Candidates of each kind, formed apart from the choice between them
  always_comb begin
    parity_first = lowest_sem(parity_log_q);
    revoke_first = lowest_sem(revoke_pend_q);
    parity_hot = parity_log_q & ~above_set(parity_log_q);
    revoke_hot = revoke_pend_q & ~above_set(revoke_pend_q);
    parity_rest = (parity_log_q & ~parity_hot) != '0;
    parity_event = make_event(ERR_PARITY_SEM, '0, parity_first[SEM_W-1:0]);
    revoke_event = make_event(ERR_SEM_REVOKE, revoke_thread_q[revoke_first[SEM_W-1:0]],
                              revoke_first[SEM_W-1:0]);
  end

  always_comb begin
    report_valid  = parity_wait_q || revoke_first[SEM_W];
    report_event  = parity_wait_q ? parity_event : revoke_event;
    report_slot1  = report_valid && !rel_event_i.valid;
    report_lost_o = report_valid && rel_event_i.valid;
  end

  // The report takes the lowest flag of its kind. Its slot is decided late by the release check,
  // so the take reaches the flags through one gate per group of eight, which only takes if its
  // group holds the flag. The lowest-flag masks are kept, because synthesis otherwise merged the
  // take into their search as a chain of gates, and one gate for all 64 flags went unbuffered.
  localparam int unsigned GROUP_W = (NUM_SEMS < 8) ? NUM_SEMS : 8;
  localparam int unsigned GROUPS = NUM_SEMS / GROUP_W;

  logic              parity_taken;
  logic              revoke_taken;
  (* keep *)logic [GROUPS-1:0] parity_group_taken;
  (* keep *)logic [GROUPS-1:0] revoke_group_taken;

  assign parity_taken = report_slot1 && parity_take_q;
  assign revoke_taken = report_slot1 && !parity_take_q;

  always_comb begin
    for (int g = 0; g < int'(GROUPS); g++) begin
      parity_group_taken[g] = parity_taken && (parity_hot[g*GROUP_W+:GROUP_W] != '0);
      revoke_group_taken[g] = revoke_taken && (revoke_hot[g*GROUP_W+:GROUP_W] != '0);
    end
  end

  always_comb begin
    err_d[0] = req_event_i;
    err_d[1] = report_slot1 ? report_event : rel_event_i;

    revoke_thread_d = revoke_thread_q;
    for (int s = 0; s < NUM_SEMS; s++) begin
      revoke_pend_d[s] = revoke_pend_q[s] && !(revoke_group_taken[s/GROUP_W] && revoke_hot[s]);
      parity_log_d[s]  = parity_log_q[s] && !(parity_group_taken[s/GROUP_W] && parity_hot[s]);
    end
    // The held end is applied per entry through its one-hot copy, with the entry's own parity
    // check. A select of the parity flag by the binary index fanned out to every revoke flop.
    for (int s = 0; s < NUM_SEMS; s++) begin
      if (end_free[s] && !end_complete[s]) begin
        revoke_pend_d[s]   = 1'b1;
        revoke_thread_d[s] = owner_i[s];
      end
      if (held_hot_q[s] && !seq_fail_q && !parity_fail_i[s] && !held_complete_q) begin
        revoke_pend_d[s]   = 1'b1;
        revoke_thread_d[s] = held_thread_q;
      end
    end
    parity_log_d |= clear_hot_o;
    if (seq_fail_q) begin
      parity_log_d[seq_fail_sem_q] = 1'b1;
    end

    // Same as parity_log_d != 0. A report takes the lowest entry away, and the table's reset
    // and a failed sequence number each add one.
    parity_wait_d = (parity_taken ? parity_rest : parity_wait_q) || clear_valid_o || seq_fail_q;

    auto_pend_d   = auto_owed - AUTO_W'(auto_owed != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      revoke_pend_q        <= '0;
      revoke_thread_q      <= '{default: '0};
      parity_log_q         <= '0;
      parity_wait_q        <= 1'b0;
      parity_take_q        <= 1'b0;
      auto_pend_q          <= '0;
      auto_add_q           <= '0;
      err_q                <= '{default: err_event_t'('0)};
      auto_release_count_o <= 1'b0;
    end else begin
      revoke_pend_q        <= revoke_pend_d;
      revoke_thread_q      <= revoke_thread_d;
      parity_log_q         <= parity_log_d;
      parity_wait_q        <= parity_wait_d;
      parity_take_q        <= parity_wait_d;
      auto_pend_q          <= auto_pend_d;
      auto_add_q           <= auto_add;
      err_q                <= err_d;
      auto_release_count_o <= auto_owed != '0;
    end
  end

  assign err_o = err_q;
  assign revoke_pend_o = revoke_pend_q;

  // The count takes the owner of last cycle's grant to be the granted thread
  logic late_owner_other;

  assign late_owner_other = late_own_i && owned_i[late_sem_i] && !parity_fail_i[late_sem_i]
      && (owner_i[late_sem_i] != late_thread_i);

  // Both copies against the OR they stand for
  `ADC_ASSERT(ParityWaitCopy, parity_wait_q == parity_first[SEM_W])
  `ADC_ASSERT(ParityTakeCopy, parity_take_q == parity_first[SEM_W])
  `ADC_NEVER(LateOwnerDiffers, late_owner_other)
  `ADC_ASSERT(ClearHotLowest, clear_hot_o == (parity_fail_i & ~above_set(parity_fail_i)))
  `ADC_ASSERT(HeldHot, held_hot_q == (held_q ? (NUM_SEMS'(1) << held_sem_q) : '0))
  `ADC_NEVER(AutoCountOverflow,
             32'(auto_pend_q) + 32'(auto_add_q) + 32'(auto_add) >= (32'(1) << AUTO_W))

  `ADC_COVER(ParityReset, clear_valid_o)
  `ADC_COVER(LogWaits, report_lost_o)
  `ADC_COVER(SeqParityFree, seq_free != '0)
  `ADC_COVER(EndHeldForRead, late_end)

endmodule
