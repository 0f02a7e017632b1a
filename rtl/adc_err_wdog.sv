// Per-thread watchdog
//
// Each thread keeps the time base value of its dispatch handshake, and in every cycle all armed
// threads are compared at once against one threshold, now + 2 - limit, prepared a cycle ahead.
// A thread that reaches it is latched as due, and the next cycle picks the lowest due thread into
// the registered expiry output. The threshold looks two cycles ahead to make up for the due flag
// and the pick, so a thread dispatched in cycle D with limit L expires in cycle D + L (D + 3 at
// the earliest).
module adc_err_wdog
  import adc_pkg::*;
(
    input  logic                     clk_i,
    // The assertion macros also sample the reset, in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic        [WDOG_W-1:0] wdog_limit_i,
    input  logic                     dispatch_fire_i,
    input  thread_t                  dispatch_thread_i,
    input  stamp_t                   dispatch_stamp_i,
    input  thread_end_t              thread_end_i     [END_SLOTS],
    output logic                     expire_valid_o,
    output thread_t                  expire_thread_o,
    output stamp_t                   expire_stamp_o
);

  `include "adc_assert.svh"

  // The time base is two bits wider than the limit. A thread left armed with the watchdog
  // disabled is marked aged once its elapsed time passes 2^20, which keeps the wrapped compare
  // inside the range where its sign bit is right.
  localparam int unsigned TIME_W = WDOG_W + 2;
  localparam int unsigned LEAD = 2;
  localparam int unsigned AGE_W = 3;
  localparam int unsigned AGE_EPOCHS = 3;
  localparam int unsigned LANES = 16;
  localparam int unsigned GROUPS = NUM_THREADS / LANES;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned GROUP_W = $clog2(GROUPS);

  typedef logic [TIME_W-1:0] time_t;
  typedef logic [LANES-1:0] lane_mask_t;
  typedef logic [GROUPS-1:0] group_mask_t;

  // Every bit looks at all lower bits at once, so the pick is a tree and never a chain
  function automatic lane_mask_t first_lane(lane_mask_t request);
    lane_mask_t onehot;
    for (int i = 0; i < LANES; i++) begin
      onehot[i] = request[i] & ~|(request & lane_mask_t'((1 << i) - 1));
    end
    return onehot;
  endfunction

  function automatic group_mask_t first_group(group_mask_t request);
    group_mask_t onehot;
    for (int i = 0; i < GROUPS; i++) begin
      onehot[i] = request[i] & ~|(request & group_mask_t'((1 << i) - 1));
    end
    return onehot;
  endfunction

  // Time base and threshold
  time_t now_q, now_d;
  time_t threshold_q, threshold_d;
  logic enabled_q, enabled_d;

  // Per-thread state
  thread_mask_t armed_q, armed_d;
  thread_mask_t due_q, due_d;
  thread_mask_t aged_q, aged_d;
  time_t                      start_q       [NUM_THREADS];
  time_t                      start_d       [NUM_THREADS];
  stamp_t                     stamp_q       [NUM_THREADS];
  stamp_t                     stamp_d       [NUM_THREADS];

  // Compare and pick
  thread_mask_t               end_mask;
  thread_mask_t               dispatch_mask;
  thread_mask_t               reached;
  thread_mask_t               stale;
  thread_mask_t               hit;
  thread_mask_t               issue_mask;
  group_mask_t                group_any;
  group_mask_t                group_pick;
  lane_mask_t                 lane_pick     [     GROUPS];
  logic         [ LANE_W-1:0] group_lane    [     GROUPS];
  stamp_t                     group_stamp   [     GROUPS];
  group_mask_t                group_cancel;
  logic         [GROUP_W-1:0] group_index;
  logic         [ LANE_W-1:0] lane_index;
  logic         [  AGE_W-1:0] stale_epoch;
  time_t                      distance;
  logic                       cancel;

  // Expiry output
  logic expire_valid_q, expire_valid_d;
  thread_t expire_thread_q, expire_thread_d;
  stamp_t expire_stamp_q, expire_stamp_d;

  // Threshold for the next cycle
  always_comb begin
    now_d       = now_q + time_t'(1);
    threshold_d = now_q + time_t'(LEAD + 1) - time_t'(wdog_limit_i);
    enabled_d   = (wdog_limit_i != '0);
  end

  // Thread ends and dispatch
  always_comb begin
    end_mask = '0;
    for (int s = 0; s < END_SLOTS; s++) begin
      if (thread_end_i[s].valid) begin
        end_mask[thread_end_i[s].thread] = 1'b1;
      end
    end

    dispatch_mask = '0;
    dispatch_mask[dispatch_thread_i] = dispatch_fire_i;
  end

  // Parallel compare
  always_comb begin
    stale_epoch = now_q[TIME_W-1-:AGE_W] - AGE_W'(AGE_EPOCHS);
    distance    = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      distance   = threshold_q - start_q[t];
      reached[t] = ~distance[TIME_W-1];
      stale[t]   = (start_q[t][TIME_W-1-:AGE_W] == stale_epoch);
    end
    hit = armed_q & (reached | aged_q) & {NUM_THREADS{enabled_q}};
  end

  // Lowest due thread, in groups of 16
  //
  // Every group picks its own lowest lane, with that lane's index and stamp, in parallel with the
  // pick of the group. The group pick then only selects among finished results, which keeps the
  // two priority chains side by side rather than one after the other.
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g]   = |due_q[g*LANES+:LANES];
      lane_pick[g]   = first_lane(due_q[g*LANES+:LANES]);
      group_lane[g]  = '0;
      group_stamp[g] = '0;
      for (int l = 0; l < LANES; l++) begin
        if (lane_pick[g][l]) begin
          group_lane[g] = group_lane[g] | LANE_W'(l);
        end
        group_stamp[g] = group_stamp[g] | (stamp_q[g*LANES+l] & {STAMP_W{lane_pick[g][l]}});
      end
    end
    group_pick  = first_group(group_any);

    group_index = '0;
    lane_index  = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (group_pick[g]) begin
        group_index = group_index | GROUP_W'(g);
        lane_index  = lane_index | group_lane[g];
      end
    end

    issue_mask = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      issue_mask[t] = group_pick[t/LANES] & lane_pick[t/LANES][t%LANES];
    end
  end

  // The pick works on registered flags only. A thread that ends or is dispatched again in this
  // cycle is cancelled after the pick by an index compare, which keeps the ports off the pick
  // path at the cost of one idle cycle when that happens. Every group compares its own candidate,
  // so the compare does not wait for the group pick and its encoded index.
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_cancel[g] = dispatch_fire_i && (dispatch_thread_i == {GROUP_W'(g), group_lane[g]});
      for (int s = 0; s < END_SLOTS; s++) begin
        group_cancel[g] |= thread_end_i[s].valid
            && (thread_end_i[s].thread == {GROUP_W'(g), group_lane[g]});
      end
    end
    cancel = |(group_pick & group_cancel);
  end

  // Expiry output
  always_comb begin
    expire_valid_d  = |(group_pick & ~group_cancel);
    expire_thread_d = {group_index, lane_index};
    expire_stamp_d  = '0;
    for (int g = 0; g < GROUPS; g++) begin
      expire_stamp_d = expire_stamp_d | (group_stamp[g] & {STAMP_W{group_pick[g]}});
    end
  end

  // Arm, due and aged flags
  always_comb begin
    armed_d = (armed_q & ~end_mask & ~issue_mask) | dispatch_mask;
    due_d   = (due_q | hit) & ~end_mask & ~issue_mask & ~dispatch_mask;
    aged_d  = (aged_q | stale) & armed_d & ~dispatch_mask;

    start_d = start_q;
    stamp_d = stamp_q;
    if (dispatch_fire_i) begin
      start_d[dispatch_thread_i] = now_q;
      stamp_d[dispatch_thread_i] = dispatch_stamp_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q          <= '0;
      threshold_q    <= '0;
      enabled_q      <= 1'b0;
      armed_q        <= '0;
      due_q          <= '0;
      aged_q         <= '0;
      expire_valid_q <= 1'b0;
    end else begin
      now_q          <= now_d;
      threshold_q    <= threshold_d;
      enabled_q      <= enabled_d;
      armed_q        <= armed_d;
      due_q          <= due_d;
      aged_q         <= aged_d;
      expire_valid_q <= expire_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    start_q         <= start_d;
    stamp_q         <= stamp_d;
    expire_thread_q <= expire_thread_d;
    expire_stamp_q  <= expire_stamp_d;
  end

  assign expire_valid_o  = expire_valid_q;
  assign expire_thread_o = expire_thread_q;
  assign expire_stamp_o  = expire_stamp_q;

  // Assertions
  `ADC_KNOWN(wdog_dispatch_known, 1'b1, dispatch_fire_i)
  `ADC_KNOWN(wdog_dispatch_payload_known, dispatch_fire_i, {dispatch_thread_i, dispatch_stamp_i})
  `ADC_KNOWN(wdog_limit_known, 1'b1, wdog_limit_i)
  `ADC_KNOWN(wdog_expire_known, expire_valid_o, {expire_thread_o, expire_stamp_o})
  `ADC_NEVER(wdog_due_unarmed, |(due_q & ~armed_q))
  `ADC_NEVER(wdog_aged_unarmed, |(aged_q & ~armed_q))
  `ADC_ASSERT(wdog_one_pick, $onehot0(issue_mask))
  `ADC_ASSERT(wdog_pick_matches, expire_valid_d == ((issue_mask != '0) && !cancel))
  `ADC_ASSERT(wdog_cancel_of_pick, cancel == |(issue_mask & (end_mask | dispatch_mask)))
  `ADC_ASSERT(wdog_pick_armed, (issue_mask & ~armed_q) == '0)
  `ADC_ASSERT(wdog_pick_lowest, (due_q != '0) |-> issue_mask == (due_q & ~(due_q - 1'b1)))
  `ADC_ASSERT(wdog_stamp_of_pick,
              (issue_mask != '0) |-> expire_stamp_d == stamp_q[{group_index, lane_index}])
  `ADC_ASSERT(wdog_expire_disarmed,
              expire_valid_o |-> !armed_q[expire_thread_o] && !due_q[expire_thread_o])

  for (genvar s = 0; s < END_SLOTS; s++) begin : gen_end_known
    `ADC_KNOWN(wdog_end_known, 1'b1, thread_end_i[s].valid)
    `ADC_KNOWN(wdog_end_thread_known, thread_end_i[s].valid, thread_end_i[s].thread)
  end

  `ADC_COVER(wdog_cover_expire, expire_valid_o)
  `ADC_COVER(wdog_cover_back_to_back, expire_valid_o && $past(expire_valid_o))
  `ADC_COVER(wdog_cover_backlog, expire_valid_o && !$onehot0(due_q))
  `ADC_COVER(wdog_cover_aged, |aged_q)
  `ADC_COVER(wdog_cover_end_cancels, |(due_q & end_mask))

endmodule
