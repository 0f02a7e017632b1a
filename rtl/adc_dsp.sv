// The dispatcher takes one descriptor per cycle, gives it a free thread and a sequence number,
// has the tracker link it, and presents it on the dispatch bus once it is linked.
// We balance load with threshold masks: for each level k we form the 64-bit mask of cores with
// at least k eligible threads, and the highest non-empty one holds the cores at the maximum, from
// which a round-robin arbiter picks. That is about twenty gate levels from the free mask back
// into it, so pick and clear close in one cycle without per-core counters to keep in step.
module adc_dsp
  import adc_pkg::*;
(
    input logic         clk_i,
    // The assertion macros also sample the reset, in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input logic         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic         enable_i,
    input thread_mask_t thread_enable_i,

    input  logic   desc_valid_i,
    output logic   desc_ready_o,
    input  desc_t  desc_i,
    input  class_e desc_class_i,

    input thread_mask_t              free_set_i,
    input logic         [EPOCHS-1:0] epoch_live_i,

    output logic      link_valid_o,
    input  logic      link_ready_i,
    output link_req_t link_o,
    input  logic      linked_valid_i,
    input  thread_t   linked_thread_i,

    output logic      dsp_valid_o,
    input  logic      dsp_ready_i,
    output dispatch_t dsp_data_o,

    output logic                 dispatch_fire_o,
    output thread_t              dispatch_thread_o,
    output stamp_t               dispatch_stamp_o,
    output logic    [THREAD_W:0] free_count_o,
    output logic                 dispatch_count_valid_o,
    output class_e               dispatch_count_class_o
);

  `include "adc_assert.svh"

  // Dispatches between issue and the bus handshake, all held in one buffer
  localparam int unsigned BUF_DEPTH = 8;
  localparam int unsigned BUF_PTR_W = $clog2(BUF_DEPTH);
  localparam int unsigned BUF_COUNT_W = $clog2(BUF_DEPTH + 1);
  localparam int unsigned LOCAL_W = $clog2(THREADS_PER_CORE);
  localparam int unsigned EPOCH_LSB = STAMP_W - EPOCH_W;

  // Free pool
  thread_mask_t free_d;
  thread_mask_t free_q;
  thread_mask_t eligible;
  thread_mask_t eligible_q;
  thread_mask_t grant_thread;
  logic         issue;

  // The eligible mask is registered so that the level tree starts at a flop, which keeps the
  // enable port out of the pick-and-clear loop. An enable change acts one cycle later.
  assign eligible = eligible_q;

  // Cores at the highest level of eligible threads
  logic [NUM_CORES-1:0] core_level[THREADS_PER_CORE];
  logic [NUM_CORES-1:0] core_top;
  logic [NUM_CORES-1:0] core_grant;
  logic [NUM_CORES-1:0][THREADS_PER_CORE-1:0] core_lowest;

  always_comb begin
    for (int core = 0; core < int'(NUM_CORES); core++) begin
      logic [THREADS_PER_CORE-1:0] slots;
      logic [THREADS_PER_CORE-1:0] below;
      logic [LOCAL_W:0] count;
      slots = eligible[core*THREADS_PER_CORE+:THREADS_PER_CORE];
      count = '0;
      below = '0;
      for (int slot = 0; slot < int'(THREADS_PER_CORE); slot++) begin
        count += (LOCAL_W + 1)'(slots[slot]);
        if (slot > 0) begin
          below[slot] = below[slot-1] | slots[slot-1];
        end
      end
      for (int level = 0; level < int'(THREADS_PER_CORE); level++) begin
        core_level[level][core] = (count > (LOCAL_W + 1)'(level));
      end
      core_lowest[core] = slots & ~below;
    end
  end

  always_comb begin
    core_top = core_level[0];
    for (int level = 1; level < int'(THREADS_PER_CORE); level++) begin
      if (|core_level[level]) begin
        core_top = core_level[level];
      end
    end
  end

  adc_rr_arb #(
      .N(NUM_CORES)
  ) u_core_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (core_top),
      .accept_i(issue),
      .grant_o (core_grant)
  );

  // Chosen thread, one-hot and encoded
  thread_t                        grant_index;
  logic    [          CORE_W-1:0] grant_core;
  logic    [         LOCAL_W-1:0] grant_local;
  logic    [THREADS_PER_CORE-1:0] grant_slots;

  always_comb begin
    grant_core  = '0;
    grant_slots = '0;
    for (int core = 0; core < int'(NUM_CORES); core++) begin
      grant_thread[core*THREADS_PER_CORE+:THREADS_PER_CORE] =
          core_grant[core] ? core_lowest[core] : '0;
      grant_slots |= core_grant[core] ? core_lowest[core] : '0;
      if (core_grant[core]) begin
        grant_core |= CORE_W'(core);
      end
    end
    grant_local = '0;
    for (int slot = 0; slot < int'(THREADS_PER_CORE); slot++) begin
      if (grant_slots[slot]) begin
        grant_local |= LOCAL_W'(slot);
      end
    end
  end

  assign grant_index = {grant_core, grant_local};

  // Sequence numbers and the stamp-span guard
  seq_t               seq_d;
  seq_t               seq_q;
  logic [EPOCH_W-1:0] seq_epoch;
  logic [EPOCH_W-1:0] retired_epoch;
  logic               epoch_blocked;

  assign seq_epoch     = seq_q[STAMP_W-1:EPOCH_LSB];
  assign retired_epoch = seq_epoch + EPOCH_W'(EPOCHS / 2);
  assign epoch_blocked = (seq_q[EPOCH_LSB-1:0] == '0) && epoch_live_i[retired_epoch];
  assign seq_d         = issue ? seq_q + 1'b1 : seq_q;

  // Dispatch buffer pointers and fill counts
  dispatch_t                   buf_q      [BUF_DEPTH];
  logic      [  BUF_PTR_W-1:0] wr_ptr_d;
  logic      [  BUF_PTR_W-1:0] wr_ptr_q;
  logic      [  BUF_PTR_W-1:0] send_ptr_d;
  logic      [  BUF_PTR_W-1:0] send_ptr_q;
  logic      [  BUF_PTR_W-1:0] link_ptr_d;
  logic      [  BUF_PTR_W-1:0] link_ptr_q;
  logic      [  BUF_PTR_W-1:0] rd_ptr_d;
  logic      [  BUF_PTR_W-1:0] rd_ptr_q;
  logic      [BUF_COUNT_W-1:0] unsent_d;
  logic      [BUF_COUNT_W-1:0] unsent_q;
  logic      [BUF_COUNT_W-1:0] unlinked_d;
  logic      [BUF_COUNT_W-1:0] unlinked_q;
  logic      [BUF_COUNT_W-1:0] linked_d;
  logic      [BUF_COUNT_W-1:0] linked_q;
  logic      [BUF_COUNT_W-1:0] used_d;
  logic      [BUF_COUNT_W-1:0] used_q;
  logic                        link_fire;
  logic                        dsp_fire;
  logic                        credit;

  // Intake, closed in the first cycle after reset
  logic                        open_q;

  assign credit       = (used_q != BUF_COUNT_W'(BUF_DEPTH));
  assign desc_ready_o = open_q && enable_i && (|eligible) && credit && !epoch_blocked;
  assign issue        = desc_valid_i && desc_ready_o;

  always_comb begin
    free_d = free_q;
    if (issue) begin
      free_d = free_d & ~grant_thread;
    end
    free_d = free_d | free_set_i;
  end

  // Buffer bookkeeping
  assign link_fire = link_valid_o && link_ready_i;
  assign dsp_fire  = dsp_valid_o && dsp_ready_i;

  always_comb begin
    wr_ptr_d   = wr_ptr_q + BUF_PTR_W'(issue);
    send_ptr_d = send_ptr_q + BUF_PTR_W'(link_fire);
    link_ptr_d = link_ptr_q + BUF_PTR_W'(linked_valid_i);
    rd_ptr_d   = rd_ptr_q + BUF_PTR_W'(dsp_fire);
    unsent_d   = unsent_q + BUF_COUNT_W'(issue) - BUF_COUNT_W'(link_fire);
    unlinked_d = unlinked_q + BUF_COUNT_W'(link_fire) - BUF_COUNT_W'(linked_valid_i);
    linked_d   = linked_q + BUF_COUNT_W'(linked_valid_i) - BUF_COUNT_W'(dsp_fire);
    used_d     = used_q + BUF_COUNT_W'(issue) - BUF_COUNT_W'(dsp_fire);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q     <= 1'b0;
      free_q     <= '1;
      eligible_q <= '0;
      seq_q      <= '0;
      wr_ptr_q   <= '0;
      send_ptr_q <= '0;
      link_ptr_q <= '0;
      rd_ptr_q   <= '0;
      unsent_q   <= '0;
      unlinked_q <= '0;
      linked_q   <= '0;
      used_q     <= '0;
    end else begin
      open_q     <= 1'b1;
      free_q     <= free_d;
      eligible_q <= free_d & thread_enable_i;
      seq_q      <= seq_d;
      wr_ptr_q   <= wr_ptr_d;
      send_ptr_q <= send_ptr_d;
      link_ptr_q <= link_ptr_d;
      rd_ptr_q   <= rd_ptr_d;
      unsent_q   <= unsent_d;
      unlinked_q <= unlinked_d;
      linked_q   <= linked_d;
      used_q     <= used_d;
    end
  end

  // Buffer payload
  always_ff @(posedge clk_i) begin
    if (issue) begin
      buf_q[wr_ptr_q] <= '{thread: grant_index, cls: desc_class_i, seq: seq_q, desc: desc_i};
    end
  end

  // Link request
  dispatch_t send_entry;

  assign send_entry = buf_q[send_ptr_q];
  assign link_valid_o = (unsent_q != '0);
  assign link_o = '{
          thread: send_entry.thread,
          domain: send_entry.desc.domain,
          stamp: send_entry.seq[STAMP_W-1:0],
          cls: send_entry.cls,
          handle: send_entry.desc.handle,
          length: send_entry.desc.length
      };

  // Dispatch bus
  assign dsp_valid_o = (linked_q != '0);
  assign dsp_data_o = buf_q[rd_ptr_q];
  assign dispatch_fire_o = dsp_fire;
  assign dispatch_thread_o = dsp_data_o.thread;
  assign dispatch_stamp_o = dsp_data_o.seq[STAMP_W-1:0];
  assign dispatch_count_valid_o = dsp_fire;
  assign dispatch_count_class_o = dsp_data_o.cls;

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

  // Handshakes
  `ADC_HANDSHAKE(LinkStable, link_valid_o, link_ready_i, link_o)
  `ADC_KNOWN(LinkKnown, link_valid_o, link_o)
  `ADC_HANDSHAKE(DispatchStable, dsp_valid_o, dsp_ready_i, dsp_data_o)
  `ADC_KNOWN(DispatchKnown, dsp_valid_o, dsp_data_o)
  `ADC_HANDSHAKE(DescStable, desc_valid_i, desc_ready_o, {desc_i, desc_class_i})
  `ADC_ASSERT(ControlKnown, !$isunknown({desc_valid_i, link_ready_i, linked_valid_i, dsp_ready_i}))

  // Free pool
  `ADC_ASSERT(GrantOneThread, issue |-> $onehot(grant_thread))
  `ADC_NEVER(GrantIneligible, issue && ((grant_thread & ~eligible) != '0))
  `ADC_NEVER(EligibleNotFree, (eligible_q & ~free_q) != '0)
  `ADC_NEVER(FreeSetOfFreeThread, (free_set_i & free_q) != '0)
  `ADC_NEVER(GrantNotAtMaximum, issue && !core_top[grant_core])

  // Buffer and link order
  `ADC_NEVER(BufferOverrun, used_q > BUF_COUNT_W'(BUF_DEPTH))
  `ADC_ASSERT(BufferCountsAgree, used_q == unsent_q + unlinked_q + linked_q)
  `ADC_NEVER(LinkedWithoutRequest, linked_valid_i && unlinked_q == '0)
  `ADC_ASSERT(LinkedInOrder, linked_valid_i |-> linked_thread_i == buf_q[link_ptr_q].thread)
  `ADC_NEVER(EpochOverrun, issue && epoch_blocked)
  `ADC_COVER(EpochStall, desc_valid_i && epoch_blocked)
  `ADC_COVER(CreditStall, desc_valid_i && !credit)

endmodule
