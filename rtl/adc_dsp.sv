// The dispatcher takes one descriptor per cycle, gives it a free thread and a sequence number,
// has the tracker link it, and presents it on the dispatch bus once it is linked.
// The thread comes from adc_dsp_pool, which picks it one cycle ahead. Up to eight dispatches
// wait in one buffer between issue and the bus handshake.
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
  localparam int unsigned EPOCH_LSB = STAMP_W - EPOCH_W;

  // Thread offered by the pool
  logic    offer_valid;
  thread_t offer_thread;
  logic    issue;

  adc_dsp_pool u_pool (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .thread_enable_i(thread_enable_i),
      .free_set_i     (free_set_i),
      .take_i         (issue),
      .offer_valid_o  (offer_valid),
      .offer_thread_o (offer_thread),
      .free_count_o   (free_count_o)
  );

  // Bit e is set when the sequence number opens an epoch and e is the epoch it would retire
  function automatic logic [EPOCHS-1:0] epoch_guard(stamp_t stamp);
    logic [EPOCH_W-1:0] retired;
    retired = stamp[STAMP_W-1:EPOCH_LSB] + EPOCH_W'(EPOCHS / 2);
    return (stamp[EPOCH_LSB-1:0] == '0) ? (EPOCHS'(1) << retired) : '0;
  endfunction

  // Sequence numbers and the stamp-span guard. The next number and its guard are kept in
  // registers of their own, so that issue only selects between flops. The next number is
  // refilled from seq_q + 2 rather than from itself, because synthesis turns a select between
  // a register and its increment back into an adder with issue on the carry.
  seq_t              seq_d;
  seq_t              seq_q;
  seq_t              seq_next_d;
  seq_t              seq_next_q;
  logic [EPOCHS-1:0] guard_d;
  logic [EPOCHS-1:0] guard_q;
  logic              epoch_blocked;

  assign epoch_blocked = |(guard_q & epoch_live_i);
  assign seq_d         = issue ? seq_next_q : seq_q;
  assign seq_next_d    = issue ? seq_q + SEQ_W'(2) : seq_next_q;
  assign guard_d       = issue ? epoch_guard(seq_next_q[STAMP_W-1:0]) : guard_q;

  // Dispatch buffer pointers and fill counts
  dispatch_t                   buf_q      [BUF_DEPTH];
  logic      [  BUF_PTR_W-1:0] wr_ptr_d;
  logic      [  BUF_PTR_W-1:0] wr_ptr_q;
  logic      [  BUF_DEPTH-1:0] send_sel_d;
  logic      [  BUF_DEPTH-1:0] send_sel_q;
  logic      [  BUF_PTR_W-1:0] link_ptr_d;
  logic      [  BUF_PTR_W-1:0] link_ptr_q;
  logic      [  BUF_PTR_W-1:0] rd_ptr_d;
  logic      [  BUF_PTR_W-1:0] rd_ptr_q;
  logic      [BUF_COUNT_W-1:0] unsent_d;
  logic      [BUF_COUNT_W-1:0] unsent_q;
  logic      [BUF_COUNT_W-1:0] unlinked_d;
  logic      [BUF_COUNT_W-1:0] unlinked_q;
  logic      [BUF_COUNT_W-1:0] unsent;
  logic      [BUF_COUNT_W-1:0] unlinked;
  logic      [BUF_COUNT_W-1:0] linked_d;
  logic      [BUF_COUNT_W-1:0] linked_q;
  logic      [BUF_COUNT_W-1:0] used_d;
  logic      [BUF_COUNT_W-1:0] used_q;
  logic                        link_fire;
  logic                        sent_q;
  logic                        dsp_fire;
  logic                        credit;

  // Buffer bookkeeping
  assign link_fire = link_valid_o && link_ready_i;
  assign dsp_fire  = dsp_valid_o && dsp_ready_i;

  // The handshakes arrive late, so both neighbours of every count are formed from the flops
  // and the handshakes only select. The select is written as AND-OR to keep synthesis from
  // folding it back into an adder.
  function automatic logic [BUF_COUNT_W-1:0] count_step(logic [BUF_COUNT_W-1:0] count, logic up,
                                                        logic down);
    logic [BUF_COUNT_W-1:0] above;
    logic [BUF_COUNT_W-1:0] below;
    above = count + 1'b1;
    below = count - 1'b1;
    return ({BUF_COUNT_W{up && !down}} & above) | ({BUF_COUNT_W{down && !up}} & below) |
        ({BUF_COUNT_W{up == down}} & count);
  endfunction

  function automatic logic [BUF_PTR_W-1:0] ptr_step(logic [BUF_PTR_W-1:0] ptr, logic advance);
    logic [BUF_PTR_W-1:0] ahead;
    ahead = ptr + 1'b1;
    return ({BUF_PTR_W{advance}} & ahead) | ({BUF_PTR_W{!advance}} & ptr);
  endfunction

  // link_fire comes at the end of the tracker's domain lookup and only sets sent_q and
  // rotates the one-hot send select. The two counts take it a cycle later, so unsent_q and
  // unlinked_q lag by the last cycle's link_fire and are corrected here.
  assign unsent   = unsent_q - BUF_COUNT_W'(sent_q);
  assign unlinked = unlinked_q + BUF_COUNT_W'(sent_q);

  always_comb begin
    wr_ptr_d   = ptr_step(wr_ptr_q, issue);
    send_sel_d = link_fire ? {send_sel_q[BUF_DEPTH-2:0], send_sel_q[BUF_DEPTH-1]} : send_sel_q;
    link_ptr_d = ptr_step(link_ptr_q, linked_valid_i);
    rd_ptr_d   = ptr_step(rd_ptr_q, dsp_fire);
    unsent_d   = count_step(unsent_q, issue, sent_q);
    unlinked_d = count_step(unlinked_q, sent_q, linked_valid_i);
    linked_d   = count_step(linked_q, linked_valid_i, dsp_fire);
    used_d     = count_step(used_q, issue, dsp_fire);
  end

  // Intake, closed in the first cycle after reset
  logic open_q;

  assign credit       = (used_q != BUF_COUNT_W'(BUF_DEPTH));
  assign desc_ready_o = open_q && enable_i && offer_valid && credit && !epoch_blocked;
  assign issue        = desc_valid_i && desc_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q     <= 1'b0;
      seq_q      <= '0;
      seq_next_q <= SEQ_W'(1);
      guard_q    <= epoch_guard('0);
      wr_ptr_q   <= '0;
      send_sel_q <= BUF_DEPTH'(1);
      link_ptr_q <= '0;
      rd_ptr_q   <= '0;
      unsent_q   <= '0;
      unlinked_q <= '0;
      sent_q     <= 1'b0;
      linked_q   <= '0;
      used_q     <= '0;
    end else begin
      open_q     <= 1'b1;
      seq_q      <= seq_d;
      seq_next_q <= seq_next_d;
      guard_q    <= guard_d;
      wr_ptr_q   <= wr_ptr_d;
      send_sel_q <= send_sel_d;
      link_ptr_q <= link_ptr_d;
      rd_ptr_q   <= rd_ptr_d;
      unsent_q   <= unsent_d;
      unlinked_q <= unlinked_d;
      sent_q     <= link_fire;
      linked_q   <= linked_d;
      used_q     <= used_d;
    end
  end

  // Buffer payload. The free entry at wr_ptr_q is written in every cycle with credit, and
  // issue only advances the pointer. This keeps issue off the enables of the whole buffer.
  always_ff @(posedge clk_i) begin
    if (credit) begin
      buf_q[wr_ptr_q] <= '{thread: offer_thread, cls: desc_class_i, seq: seq_q, desc: desc_i};
    end
  end

  // Link request
  dispatch_t send_entry;

  always_comb begin
    send_entry = '0;
    for (int entry = 0; entry < int'(BUF_DEPTH); entry++) begin
      send_entry |= send_sel_q[entry] ? buf_q[entry] : '0;
    end
  end

  assign link_valid_o = (unsent != '0);
  assign link_o = '{
          thread: send_entry.thread,
          domain: send_entry.desc.domain,
          stamp: send_entry.seq[STAMP_W-1:0],
          cls: send_entry.cls,
          handle: send_entry.desc.handle,
          length: send_entry.desc.length
      };

  // Head thread and stamp for the watchdog
  //
  // The watchdog decodes the dispatch thread into the enables of all its per-thread registers,
  // so the thread and stamp of the entry at rd_ptr_q are kept in flops of their own rather than
  // read through the buffer select. The next head is read with a pointer one ahead, and the fill
  // count shows when the entry being written becomes the head. dont_touch keeps synthesis from
  // turning the pointer one ahead back into rd_ptr_q plus one.
  thread_t                 head_thread_d;
  thread_t                 head_thread_q;
  stamp_t                  head_stamp_d;
  stamp_t                  head_stamp_q;
  (* dont_touch = "true" *)
  logic    [BUF_PTR_W-1:0] rd_next_q;
  logic    [BUF_PTR_W-1:0] rd_next_d;
  thread_t                 follow_thread;
  stamp_t                  follow_stamp;

  assign rd_next_d     = ptr_step(rd_next_q, dsp_fire);
  assign follow_thread = buf_q[rd_next_q].thread;
  assign follow_stamp  = buf_q[rd_next_q].seq[STAMP_W-1:0];

  always_comb begin
    if (dsp_fire) begin
      head_thread_d = (used_q == BUF_COUNT_W'(1)) ? offer_thread : follow_thread;
      head_stamp_d  = (used_q == BUF_COUNT_W'(1)) ? seq_q[STAMP_W-1:0] : follow_stamp;
    end else begin
      head_thread_d = (used_q == '0) ? offer_thread : head_thread_q;
      head_stamp_d  = (used_q == '0) ? seq_q[STAMP_W-1:0] : head_stamp_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_next_q <= BUF_PTR_W'(1);
    end else begin
      rd_next_q <= rd_next_d;
    end
  end

  always_ff @(posedge clk_i) begin
    head_thread_q <= head_thread_d;
    head_stamp_q  <= head_stamp_d;
  end

  // Dispatch bus
  assign dsp_valid_o = (linked_q != '0);
  assign dsp_data_o = buf_q[rd_ptr_q];
  assign dispatch_fire_o = dsp_fire;
  assign dispatch_thread_o = head_thread_q;
  assign dispatch_stamp_o = head_stamp_q;
  assign dispatch_count_valid_o = dsp_fire;
  assign dispatch_count_class_o = dsp_data_o.cls;

  // Handshakes
  `ADC_HANDSHAKE(LinkStable, link_valid_o, link_ready_i, link_o)
  `ADC_KNOWN(LinkKnown, link_valid_o, link_o)
  `ADC_HANDSHAKE(DispatchStable, dsp_valid_o, dsp_ready_i, dsp_data_o)
  `ADC_KNOWN(DispatchKnown, dsp_valid_o, dsp_data_o)
  `ADC_HANDSHAKE(DescStable, desc_valid_i, desc_ready_o, {desc_i, desc_class_i})
  `ADC_ASSERT(ControlKnown, !$isunknown({desc_valid_i, link_ready_i, linked_valid_i, dsp_ready_i}))

  // Buffer and link order
  `ADC_NEVER(BufferOverrun, used_q > BUF_COUNT_W'(BUF_DEPTH))
  `ADC_ASSERT(BufferCountsAgree, used_q == unsent + unlinked + linked_q)
  `ADC_NEVER(LinkedWithoutRequest, linked_valid_i && unlinked == '0)
  `ADC_ASSERT(SendSelectOneHot, $onehot(send_sel_q))
  `ADC_ASSERT(ReadPointerAhead, rd_next_q == rd_ptr_q + 1'b1)
  `ADC_ASSERT(FillMatchesPointers, BUF_PTR_W'(wr_ptr_q - rd_ptr_q) == BUF_PTR_W'(used_q))
  `ADC_ASSERT(HeadThreadMatches, dsp_valid_o |-> head_thread_q == dsp_data_o.thread)
  `ADC_ASSERT(HeadStampMatches, dsp_valid_o |-> head_stamp_q == dsp_data_o.seq[STAMP_W-1:0])
  `ADC_ASSERT(LinkedInOrder, linked_valid_i |-> linked_thread_i == buf_q[link_ptr_q].thread)
  `ADC_NEVER(EpochOverrun, issue && epoch_blocked)
  `ADC_ASSERT(SeqNextAhead, seq_next_q == seq_q + 1'b1)
  `ADC_ASSERT(GuardMatchesSeq, guard_q == epoch_guard(seq_q[STAMP_W-1:0]))
  `ADC_COVER(EpochStall, desc_valid_i && epoch_blocked)
  `ADC_COVER(CreditStall, desc_valid_i && !credit)

endmodule
