// Free-thread pool of the dispatcher and the thread it offers for the next descriptor.
// The offer for the next cycle is picked one cycle ahead from registered eligible threads and
// per-core level masks. We pick it twice in parallel, once for the case that the current offer
// is taken (that thread left out, its core one level lower, round-robin restarting after it) and
// once for the case that it is not, and take_i only selects between the two at the end.
module adc_dsp_pool
  import adc_pkg::*;
(
    input  logic                      clk_i,
    // The assertion macros also sample the reset, in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  thread_mask_t              thread_enable_i,
    input  thread_mask_t              free_set_i,
    input  logic                      take_i,
    output logic                      offer_valid_o,
    output thread_t                   offer_thread_o,
    output logic         [THREAD_W:0] free_count_o
);

  `include "adc_assert.svh"

  localparam int unsigned LEVELS = THREADS_PER_CORE;
  localparam int unsigned SPAN = 2 * NUM_CORES;
  localparam int unsigned STAGES = $clog2(SPAN);

  typedef logic [NUM_CORES-1:0] core_mask_t;
  typedef logic [THREADS_PER_CORE-1:0] slot_mask_t;
  typedef logic [LEVELS-1:0][NUM_CORES-1:0] level_mask_t;

  function automatic slot_mask_t first_slot(slot_mask_t slots);
    slot_mask_t first;
    for (int slot = 0; slot < int'(THREADS_PER_CORE); slot++) begin
      first[slot] = slots[slot] && !(|(slots & ((slot_mask_t'(1) << slot) - 1'b1)));
    end
    return first;
  endfunction

  // Bit l of a core is set when the core has more than l eligible threads
  function automatic level_mask_t levels_of(thread_mask_t eligible);
    level_mask_t            level;
    logic        [LEVELS:0] count;
    for (int core = 0; core < int'(NUM_CORES); core++) begin
      count = '0;
      for (int slot = 0; slot < int'(THREADS_PER_CORE); slot++) begin
        count += (LEVELS + 1)'(eligible[core*THREADS_PER_CORE+slot]);
      end
      for (int index = 0; index < int'(LEVELS); index++) begin
        level[index][core] = (count > (LEVELS + 1)'(index));
      end
    end
    return level;
  endfunction

  // The levels are nested, so the cores at the highest non-empty level are those present at
  // every non-empty level. This form has no priority chain over the levels.
  function automatic core_mask_t top_cores(level_mask_t level);
    core_mask_t top;
    top = level[0];
    for (int index = 1; index < int'(LEVELS); index++) begin
      top &= level[index] | {NUM_CORES{!(|level[index])}};
    end
    return top;
  endfunction

  function automatic thread_mask_t threads_in(core_mask_t cores);
    thread_mask_t threads;
    for (int index = 0; index < int'(NUM_CORES); index++) begin
      threads[index*THREADS_PER_CORE+:THREADS_PER_CORE] = {THREADS_PER_CORE{cores[index]}};
    end
    return threads;
  endfunction

  // The lowest eligible thread of every core
  function automatic thread_mask_t first_slots(thread_mask_t eligible);
    thread_mask_t first;
    for (int index = 0; index < int'(NUM_CORES); index++) begin
      first[index*THREADS_PER_CORE+:THREADS_PER_CORE] =
          first_slot(eligible[index*THREADS_PER_CORE+:THREADS_PER_CORE]);
    end
    return first;
  endfunction

  // Pool, eligible set and levels
  thread_mask_t free_d;
  thread_mask_t free_q;
  thread_mask_t eligible_d;
  thread_mask_t eligible_q;
  level_mask_t  level_d;
  level_mask_t  level_q;

  // Cores after the last dispatched one, for round-robin among equals
  core_mask_t   after_d;
  core_mask_t   after_q;

  // Offer for this cycle, with its core and the cores after it. The thread is not registered
  // as such. We keep the lowest eligible thread of every core, chosen from the same set as
  // the core, and the core selects among them, so the round-robin ends at pick_core_q.
  logic         pick_valid_d;
  logic         pick_valid_q;
  thread_mask_t pick_first_d;
  thread_mask_t pick_first_q;
  thread_mask_t pick_thread;
  core_mask_t   pick_core_d;
  core_mask_t   pick_core_q;
  core_mask_t   pick_after_d;
  core_mask_t   pick_after_q;

  always_comb begin
    free_d = free_q;
    if (take_i) begin
      free_d = free_d & ~pick_thread;
    end
    free_d = free_d | free_set_i;
  end

  assign eligible_d = free_d & thread_enable_i;
  assign level_d    = levels_of(eligible_d);
  assign after_d    = take_i ? pick_after_q : after_q;

  // Copies of the offered core per level
  core_mask_t pick_core_copy [LEVELS];
  core_mask_t pick_after_copy[LEVELS];

  // The taken case reads the offered core at every level, so every level gets its own copy.
  // dont_touch stops synthesis from merging the copies back into one register.
  for (genvar level = 0; level < int'(LEVELS); level++) begin : g_copy
    (* dont_touch = "true" *)core_mask_t pick_core_copy_q;
    (* dont_touch = "true" *)core_mask_t pick_after_copy_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pick_core_copy_q  <= '0;
        pick_after_copy_q <= '1;
      end else begin
        pick_core_copy_q  <= pick_core_d;
        pick_after_copy_q <= pick_after_d;
      end
    end

    assign pick_core_copy[level]  = pick_core_copy_q;
    assign pick_after_copy[level] = pick_after_copy_q;

    `ADC_ASSERT(PickCopyMatches,
                {pick_core_copy_q, pick_after_copy_q} == {pick_core_q, pick_after_q})
  end

  // Levels once the offer is taken
  level_mask_t taken_level;

  always_comb begin
    for (int index = 0; index < int'(LEVELS); index++) begin
      taken_level[index] = level_q[index] & ~pick_core_copy[index];
      if (index + 1 < int'(LEVELS)) begin
        taken_level[index] |= level_q[index+1] & pick_core_copy[index];
      end
    end
  end

  // Round-robin at every level of both cases
  core_mask_t level_grant[2][LEVELS];
  core_mask_t level_after[2][LEVELS];

  // Every search is a round-robin over a doubled vector: the cores after the pointer in the low
  // half, all cores of the level in the high half, so the first set bit is the grant. Every
  // stage of the prefix OR is marked keep, because without it synthesis turned the prefix into
  // long OR chains.
  for (genvar taken = 0; taken < 2; taken++) begin : g_case
    for (genvar level = 0; level < int'(LEVELS); level++) begin : g_level
      core_mask_t search_all;
      core_mask_t search_after;
      logic [SPAN-1:0] search;
      (* keep *) logic [STAGES:0][SPAN-1:0] prefix;
      logic low_any;
      logic [SPAN-1:0] first;
      core_mask_t high_after;

      // All cores of the level, then those after the pointer
      if (taken == 0) begin : g_kept
        assign search_all   = level_q[level];
        assign search_after = level_q[level] & after_q;
      end else begin : g_taken
        assign search_all   = taken_level[level];
        assign search_after = taken_level[level] & pick_after_copy[level];
      end

      assign search = {search_all, search_after};

      // Kogge-Stone prefix OR
      assign prefix[0] = search;
      for (genvar stage = 0; stage < int'(STAGES); stage++) begin : g_stage
        assign prefix[stage+1] = prefix[stage] | (prefix[stage] << (2 ** stage));
      end

      // Grant and the cores after it
      assign low_any = prefix[STAGES][NUM_CORES-1];
      assign first = search & ~(prefix[STAGES] << 1);
      assign level_grant[taken][level] = first[NUM_CORES-1:0] | first[SPAN-1:NUM_CORES];

      always_comb begin
        for (int core = 0; core < int'(NUM_CORES); core++) begin
          high_after[core] = prefix[STAGES][NUM_CORES+core-1] && !low_any;
        end
      end

      assign level_after[taken][level] = core_mask_t'(prefix[STAGES][NUM_CORES-1:0] << 1) |
          high_after;

      `ADC_ASSERT(GrantOneHot, $onehot0(level_grant[taken][level]))
    end
  end

  // Non-empty levels, registered for the kept case. The taken case reduces its levels directly,
  // which is shallower than waiting for the top bit of the prefix.
  logic [LEVELS-1:0] filled_d;
  logic [LEVELS-1:0] filled_q;
  logic [  LEVELS:0] kept_filled;
  logic [  LEVELS:0] taken_filled;

  always_comb begin
    for (int index = 0; index < int'(LEVELS); index++) begin
      filled_d[index] = |level_d[index];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= '1;
    end else begin
      filled_q <= filled_d;
    end
  end

  always_comb begin
    kept_filled  = {1'b0, filled_q};
    taken_filled = '0;
    for (int index = 0; index < int'(LEVELS); index++) begin
      taken_filled[index] = |taken_level[index];
    end
  end

  // Result of the highest non-empty level
  core_mask_t kept_grant;
  core_mask_t kept_after;
  core_mask_t taken_grant;
  core_mask_t taken_after;

  always_comb begin
    kept_grant  = '0;
    kept_after  = '0;
    taken_grant = '0;
    taken_after = '0;
    for (int index = 0; index < int'(LEVELS); index++) begin
      if (kept_filled[index] && !kept_filled[index+1]) begin
        kept_grant |= level_grant[0][index];
        kept_after |= level_after[0][index];
      end
      if (taken_filled[index] && !taken_filled[index+1]) begin
        taken_grant |= level_grant[1][index];
        taken_after |= level_after[1][index];
      end
    end
  end

  thread_mask_t taken_eligible;

  assign taken_eligible = eligible_q & ~pick_thread;

  assign pick_valid_d   = take_i ? taken_filled[0] : kept_filled[0];
  assign pick_first_d   = take_i ? first_slots(taken_eligible) : first_slots(eligible_q);
  assign pick_core_d    = take_i ? taken_grant : kept_grant;
  assign pick_after_d   = take_i ? taken_after : kept_after;

  // Reset values make the first cycle pick thread 0, which is offered in the second cycle
  // if it is enabled.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q       <= '1;
      eligible_q   <= '1;
      level_q      <= '1;
      after_q      <= '1;
      pick_valid_q <= 1'b0;
      pick_first_q <= '0;
      pick_core_q  <= '0;
      pick_after_q <= '1;
    end else begin
      free_q       <= free_d;
      eligible_q   <= eligible_d;
      level_q      <= level_d;
      after_q      <= after_d;
      pick_valid_q <= pick_valid_d;
      pick_first_q <= pick_first_d;
      pick_core_q  <= pick_core_d;
      pick_after_q <= pick_after_d;
    end
  end

  assign pick_thread = pick_first_q & threads_in(pick_core_q);

  // The offer lapses when its thread was disabled meanwhile
  always_comb begin
    offer_thread_o = '0;
    for (int thread = 0; thread < int'(NUM_THREADS); thread++) begin
      if (pick_thread[thread]) begin
        offer_thread_o |= THREAD_W'(thread);
      end
    end
  end

  assign offer_valid_o = pick_valid_q && (|(pick_thread & eligible_q));

  // Free threads, one cycle behind the pool
  logic [THREAD_W:0] free_count_d;
  logic [THREAD_W:0] free_count_q;

  always_comb begin
    free_count_d = '0;
    for (int thread = 0; thread < int'(NUM_THREADS); thread++) begin
      free_count_d += (THREAD_W + 1)'(free_q[thread]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q <= (THREAD_W + 1)'(NUM_THREADS);
    end else begin
      free_count_q <= free_count_d;
    end
  end

  assign free_count_o = free_count_q;

`ifndef SYNTHESIS
  // Eligible count of the picked core against the largest one, counted afresh
  int pick_count;
  int most_count;

  always_comb begin
    thread_mask_t source;
    source     = take_i ? taken_eligible : eligible_q;
    pick_count = -1;
    most_count = 0;
    for (int core = 0; core < int'(NUM_CORES); core++) begin
      int count;
      count = $countones(source[core*THREADS_PER_CORE+:THREADS_PER_CORE]);
      if (count > most_count) most_count = count;
      if (pick_core_d[core]) pick_count = count;
    end
  end

  function automatic logic [LEVELS-1:0] filled_of(level_mask_t level);
    logic [LEVELS-1:0] filled;
    for (int index = 0; index < int'(LEVELS); index++) filled[index] = (level[index] != '0);
    return filled;
  endfunction

  function automatic bit first_per_core(thread_mask_t threads);
    for (int core = 0; core < int'(NUM_CORES); core++) begin
      if ($countones(threads[core*THREADS_PER_CORE+:THREADS_PER_CORE]) > 1) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Round-robin over one level with a plain scan, for the check below
  task automatic round_robin(input core_mask_t cores, input core_mask_t after,
                             output core_mask_t grant, output core_mask_t grant_after);
    core_mask_t masked;
    core_mask_t source;
    logic       seen;
    masked      = cores & after;
    source      = (masked != '0) ? masked : cores;
    grant       = '0;
    grant_after = '0;
    seen        = 1'b0;
    for (int core = 0; core < int'(NUM_CORES); core++) begin
      grant_after[core] = seen;
      if (source[core] && !seen) grant[core] = 1'b1;
      seen |= source[core];
    end
  endtask

  // The same pick searched over the top level alone
  core_mask_t search_grant;
  core_mask_t search_after;

  always_comb begin
    if (take_i) begin
      round_robin(top_cores(taken_level), pick_after_q, search_grant, search_after);
    end else begin
      round_robin(top_cores(level_q), after_q, search_grant, search_after);
    end
  end
`endif

  // Offer and pool
  `ADC_ASSERT(TakeKnown, !$isunknown(take_i))
  `ADC_NEVER(TakeWithoutOffer, take_i && !offer_valid_o)
  `ADC_ASSERT(OfferOneThread, pick_valid_q |-> $onehot(pick_thread) && $onehot(pick_core_q))
  `ADC_ASSERT(AfterAbovePick, pick_valid_q |-> pick_after_q == ~((pick_core_q << 1) - 1'b1))
  `ADC_ASSERT(FirstOnePerCore, first_per_core(pick_first_q))
  `ADC_NEVER(OfferNotFree, pick_valid_q && ((pick_thread & ~free_q) != '0))
  `ADC_NEVER(EligibleNotFree, (eligible_q & ~free_q) != '0)
  `ADC_NEVER(FreeSetOfFreeThread, (free_set_i & free_q) != '0)
  `ADC_ASSERT(LevelsMatchEligible, level_q == levels_of(eligible_q))
  `ADC_ASSERT(FilledMatchesLevels, filled_q == filled_of(level_q))
  `ADC_NEVER(PickNotAtMaximum, pick_valid_d && pick_count != most_count)
  `ADC_NEVER(PickMissed, !pick_valid_d && most_count != 0)
  `ADC_ASSERT(PickMatchesTopSearch, {pick_core_d, pick_after_d} == {search_grant, search_after})
  `ADC_COVER(OfferLapsed, pick_valid_q && !offer_valid_o)
  `ADC_COVER(TakenCoreStillTop, take_i && (pick_core_d == pick_core_q))

endmodule
