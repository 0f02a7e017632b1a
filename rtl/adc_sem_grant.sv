// Grant stages of the semaphore unit
//
// Each cycle one grant is selected, round-robin among three sources: the free semaphores with a
// waiter, the error grants of rejected requests, and the owed error grants. The grant is
// performed in the next cycle and goes into a four-entry output buffer. The sequence numbers of
// accepted requests are kept in a RAM and read at the perform stage, so a grant from a queue or
// an owed grant gets its number one cycle after it enters the buffer. Error grants of rejected
// requests wait in a small buffer and leave oldest first among those allowed to leave. The held
// error grants counted per thread leave through the owed grants once their thread has no
// pending request.
module adc_sem_grant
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
    input logic    [NUM_SEMS-1:0] waiting_i,
    input thread_t                head_i       [NUM_SEMS],
    input logic    [NUM_SEMS-1:0] parity_fail_i,
    input logic    [NUM_SEMS-1:0] head_moved_i,
    input logic    [NUM_SEMS-1:0] revoke_pend_i,

    // Thread state
    input thread_mask_t queued_i,
    input thread_mask_t owed_i,
    input thread_mask_t pending_i,
    input thread_mask_t due_i,
    input thread_mask_t pend_parity_i,
    input sem_t         pend_sem_i   [NUM_THREADS],
    input thread_end_t  end_i        [  END_SLOTS],
    input thread_mask_t ending_i,

    // Sequence number of an accepted request
    input logic    seq_write_i,
    input thread_t seq_thread_i,
    input seq_t    seq_i,

    // Error grant of a rejected request
    input  logic                      reject_push_i,
    input  reject_t                   reject_i,
    output logic    [ERR_COUNT_W-1:0] reject_count_o,

    // Request accepted in this cycle, whose grants wait for the older error grants of its thread
    input logic    accept_valid_i,
    input thread_t accept_thread_i,

    // Pop of the selected queue, and the attempt before the checks of the entry
    output logic    pop_try_o,
    output logic    pop_valid_o,
    output sem_t    pop_sem_o,
    output logic [NUM_SEMS-1:0] pop_sem_hot_o,
    output thread_t pop_head_o,
    output thread_mask_t pop_head_sel_o,
    output logic    pop_own_o,
    output logic    pop_gated_o,

    // Grants performed
    output logic    grant_live_o,
    output logic    owed_live_o,
    output thread_t owed_thread_o,
    output logic    due_live_o,

    // Grant performed in the previous cycle, whose sequence number is read now, and whether the
    // number failed parity
    output logic    late_own_o,
    output sem_t    late_sem_o,
    output thread_t late_thread_o,
    output logic    seq_fail_o,

    // Grant channel
    output logic     sem_gnt_valid_o,
    input  logic     sem_gnt_ready_i,
    output sem_gnt_t sem_gnt_data_o,
    output logic     grant_count_o
);

  `include "adc_assert.svh"

  localparam int unsigned OUT_GRANTS = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_GRANTS + 1);
  localparam int unsigned SOURCES = 3;
  localparam int unsigned SRC_SEM = 0;
  localparam int unsigned SRC_REJECT = 1;
  localparam int unsigned SRC_OWED = 2;
  localparam int unsigned LOW_W = THREAD_W / 2;
  localparam int unsigned HIGH_W = THREAD_W - LOW_W;
  localparam int unsigned HEAD_W = THREAD_W + (1 << HIGH_W) + (1 << LOW_W);

  logic         [   NUM_SEMS-1:0] sem_cand;
  logic                           sem_valid;
  sem_t                           sem_pick;
  thread_t                        sem_head;
  logic         [(1<<HIGH_W)-1:0] sem_head_high;
  logic         [ (1<<LOW_W)-1:0] sem_head_low;
  thread_mask_t                   owed_cand_d;
  thread_mask_t                   owed_cand_q;
  logic                           sem_taken_q;
  logic         [   NUM_SEMS-1:0] parity_seen_q;
  logic                           owed_taken_q;
  logic                           owed_valid;
  thread_t                        owed_pick;
  logic         [    SOURCES-1:0] source_req;
  logic         [    SOURCES-1:0] source_pick;
  logic                           select_go;
  logic         [OUT_COUNT_W-1:0] out_count;
  logic                           out_empty;
  logic                           out_push;
  out_grant_t                     out_data;
  out_grant_t                     out_head;
  logic                           out_pop;
  logic                           reject_take;
  logic                           reject_any;
  sem_gnt_t                       reject_out;
  logic                           head_gated;
  logic                           owed_gated;

  logic                           grant_valid_q;
  logic         [    SOURCES-1:0] grant_source_q;
  sem_t                           grant_sem_q;
  logic         [   NUM_SEMS-1:0] grant_sem_hot_q;
  thread_t                        grant_thread_q;
  thread_t                        grant_head_q;
  logic         [(1<<HIGH_W)-1:0] grant_head_high_q;
  logic         [ (1<<LOW_W)-1:0] grant_head_low_q;
  // Copies of the head's halves for the reject gate alone. The halves also drive the 256-way
  // head select, and dont_touch keeps synthesis from merging the copies back.
  (* dont_touch = "true" *)
  logic         [(1<<HIGH_W)-1:0] gate_head_high_q;
  (* dont_touch = "true" *)
  logic         [ (1<<LOW_W)-1:0] gate_head_low_q;
  thread_mask_t                   grant_head_sel;
  logic                           head_live;
  logic                           grant_pop;
  logic                           grant_live;
  logic                           owed_live;
  logic                           due_live;

  // Select. The choice in flight is kept out, and the output buffer has room for it whatever the
  // ready input does, because only the perform stage pushes. The pickers keep their own pick in
  // flight out of this cycle's pick, from a mask registered with it, because the select decides
  // too late to mask every registered candidate and a decode of the registered index took too
  // long. Each picker's taken flag has a flop of its own, which drives its positions directly.
  //
  // The semaphore candidates take the parity check of the previous cycle, to keep the parity
  // trees off the pick. An entry is only written while it passes, with good parity, and a failing
  // entry keeps failing until its reset leaves it idle, so the flag differs from this cycle's
  // check only in the first cycle of an upset. There the entry can still be picked, and the
  // perform stage gives up the slot.
  always_comb begin
    for (int s = 0; s < NUM_SEMS; s++) begin
      sem_cand[s] = !owned_i[s] && waiting_i[s] && !parity_seen_q[s] && !revoke_pend_i[s];
    end
    owed_cand_d = (owed_i & ~ending_i) | due_i;
    if (owed_taken_q) begin
      owed_cand_d[grant_thread_q] = 1'b0;
    end
  end

  assign source_req[SRC_SEM] = sem_valid;
  // No reject is selected while another one is in flight, so the buffer holds still between the
  // select and the perform of its entry.
  assign source_req[SRC_REJECT] = reject_any && !(grant_valid_q && grant_source_q[SRC_REJECT]);
  assign source_req[SRC_OWED] = owed_valid;
  assign select_go = (out_count <= OUT_COUNT_W'(OUT_GRANTS - 2)) && (|source_req);

  adc_rr_arb #(
      .N(SOURCES)
  ) u_source_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (source_req),
      .accept_i(select_go),
      .grant_o (source_pick)
  );

  // The head of each queue leaves the semaphore picker with the pick, together with the one-hot
  // halves of its number, which are decoded for every entry ahead of the pick. A decode behind
  // the pick was the last step of the head's halves. The picks for a taken and a kept previous
  // pick are built apart, because the taken flag fans out to every position.
  logic [HEAD_W-1:0] head_word[NUM_SEMS];
  logic [HEAD_W-1:0] sem_word;

  always_comb begin
    for (int s = 0; s < NUM_SEMS; s++) begin
      head_word[s] = {
        (1 << HIGH_W)'(1) << (head_i[s] >> LOW_W),
        (1 << LOW_W)'(1) << head_i[s][LOW_W-1:0],
        head_i[s]
      };
    end
  end

  assign {sem_head_high, sem_head_low, sem_head} = sem_word;

  adc_sem_pick #(
      .N          (NUM_SEMS),
      .DATA_W     (HEAD_W),
      .SPLIT_TAKEN(1'b1),
      .PREFIX_PICK(1'b1)
  ) u_sem_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (sem_cand),
      .data_i       (head_word),
      .taken_i      (sem_taken_q),
      .taken_index_i(grant_sem_q),
      .valid_o      (sem_valid),
      .index_o      (sem_pick),
      .data_o       (sem_word),
      /* verilator lint_off PINCONNECTEMPTY */
      .last_hot_o   ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  adc_sem_pick #(
      .N          (NUM_THREADS),
      .SPLIT_TAKEN(1'b1)
  ) u_owed_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (owed_cand_q),
      .data_i       ('{default: '0}),
      .taken_i      (owed_taken_q),
      .taken_index_i(grant_thread_q),
      .valid_o      (owed_valid),
      .index_o      (owed_pick),
      /* verilator lint_off PINCONNECTEMPTY */
      .data_o       (),
      .last_hot_o   ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_cand_q    <= '0;
      grant_valid_q  <= 1'b0;
      grant_source_q <= '0;
      sem_taken_q    <= 1'b0;
      owed_taken_q   <= 1'b0;
      grant_sem_q    <= '0;
      grant_sem_hot_q <= NUM_SEMS'(1);
      grant_thread_q <= '0;
      grant_head_q   <= '0;
      grant_head_high_q <= (1 << HIGH_W)'(1);
      grant_head_low_q <= (1 << LOW_W)'(1);
      gate_head_high_q <= (1 << HIGH_W)'(1);
      gate_head_low_q <= (1 << LOW_W)'(1);
      parity_seen_q  <= '0;
    end else begin
      owed_cand_q    <= owed_cand_d;
      grant_valid_q  <= select_go;
      grant_source_q <= source_pick;
      sem_taken_q    <= select_go && source_pick[SRC_SEM];
      owed_taken_q   <= select_go && source_pick[SRC_OWED];
      grant_sem_q    <= sem_pick;
      grant_sem_hot_q <= NUM_SEMS'(1) << sem_pick;
      grant_thread_q <= owed_pick;
      grant_head_q   <= sem_head;
      grant_head_high_q <= sem_head_high;
      grant_head_low_q <= sem_head_low;
      gate_head_high_q <= sem_head_high;
      gate_head_low_q <= sem_head_low;
      parity_seen_q  <= parity_fail_i;
    end
  end

  // Perform. The head is read at the select, so a queue whose head an unlink removed since then,
  // or an entry failing parity, gives up the slot. A head whose request was cancelled, or whose
  // thread ends now, is only dropped.
  //
  // No check here compares the registered head. The table flags every entry whose head it
  // rewrote in the previous cycle, and the pending state is read through a select of the head
  // built from two registered one-hot halves of its number. The binary head reached the entry
  // writes through nets of fan-out above a hundred and a 256-way read, which did not fit.
  logic [NUM_SEMS-1:0] pop_entry_ok;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      grant_head_sel[t] = grant_head_high_q[t>>LOW_W] && grant_head_low_q[t%(1<<LOW_W)];
    end
    for (int s = 0; s < NUM_SEMS; s++) begin
      pop_entry_ok[s] = waiting_i[s] && !parity_fail_i[s] && !head_moved_i[s];
    end
  end

  // A grant of a thread that still has an older error grant in the reject buffer gives up its
  // slot, so the error grant leaves first.
  assign head_live = ((grant_head_sel & queued_i) != '0) && !ends_now(grant_head_q, end_i);
  assign grant_pop = grant_valid_q && grant_source_q[SRC_SEM]
      && ((pop_entry_ok & grant_sem_hot_q) != '0) && !head_gated;
  assign grant_live = grant_pop && head_live;
  assign owed_live = grant_valid_q && grant_source_q[SRC_OWED] && owed_i[grant_thread_q]
      && !ends_now(
      grant_thread_q, end_i
  ) && !owed_gated;
  assign due_live = grant_valid_q && grant_source_q[SRC_OWED] && due_i[grant_thread_q]
      && !owed_gated;
  assign reject_take = grant_valid_q && grant_source_q[SRC_REJECT];

  assign pop_try_o = grant_valid_q && grant_source_q[SRC_SEM];
  assign pop_valid_o = grant_pop;
  assign pop_sem_o = grant_sem_q;
  assign pop_sem_hot_o = grant_sem_hot_q;
  assign pop_head_o = grant_head_q;
  assign pop_head_sel_o = grant_head_sel;
  assign pop_own_o = head_live;
  assign pop_gated_o = head_gated;
  assign grant_live_o = grant_live;
  assign owed_live_o = owed_live;
  assign owed_thread_o = grant_thread_q;
  assign due_live_o = due_live;

  // The word is chosen by the registered source alone and pushed only if live, to keep the
  // liveness checks off the buffer's data. The late registers take it in every cycle, and the
  // log reads them only behind late_valid_q.
  assign out_push = grant_live || reject_take || owed_live || due_live;

  // A held error grant is always GNT_ERR_REQUEST, and only an owed one takes the parity flag
  thread_mask_t owed_parity;

  assign owed_parity = pend_parity_i & owed_i;

  always_comb begin
    out_data = '0;
    if (grant_source_q[SRC_SEM]) begin
      out_data.late_seq     = 1'b1;
      out_data.grant.status = GNT_OK;
      out_data.grant.sem    = grant_sem_q;
      out_data.grant.thread = grant_head_q;
    end else if (grant_source_q[SRC_REJECT]) begin
      out_data.grant = reject_out;
    end else begin
      out_data.late_seq     = 1'b1;
      out_data.grant.status = owed_parity[grant_thread_q] ? GNT_ERR_PARITY : GNT_ERR_REQUEST;
      out_data.grant.sem    = pend_sem_i[grant_thread_q];
      out_data.grant.thread = grant_thread_q;
    end
  end

  // Error grants of rejected requests. The buffer is kept in age order, entry 0 the oldest, and
  // closes up behind a taken entry. A reject of a second request for the semaphore of a pending
  // request carries the same semaphore and sequence number as the grant of the first, so its
  // entry is held until the first is answered. The hold is released once the thread is seen
  // without a pending request and is not set again, because a later request of the thread waits
  // for this entry. Entries that are not held leave oldest first.
  //
  // An entry also records whether a later request of its thread was accepted while it waited.
  // The grants of that request are not performed while such an entry is stored.
  reject_t                   reject_q            [ERR_GRANTS];
  logic    [ ERR_GRANTS-1:0] reject_valid_q;
  logic    [ ERR_GRANTS-1:0] reject_hold_q;
  logic    [ ERR_GRANTS-1:0] reject_gates_q;
  logic    [ ERR_GRANTS-1:0] reject_ready;
  logic    [ ERR_GRANTS-1:0] reject_gate_head;
  logic    [ ERR_GRANTS-1:0] reject_gate_owed;
  logic    [ERR_INDEX_W-1:0] reject_pick;
  logic    [ERR_INDEX_W-1:0] reject_pick_q;
  logic    [ERR_COUNT_W-1:0] reject_count;
  // Copy of each entry's thread for the gate of the semaphore grant, whose select lies ahead of
  // the pop. The thread itself also feeds the hold's read of the pending state and the compares.
  (* dont_touch = "true" *)
  thread_t                   reject_gate_thread_q[ERR_GRANTS];

  always_comb begin
    reject_pick  = '0;
    reject_count = '0;
    for (int i = ERR_GRANTS - 1; i >= 0; i--) begin
      reject_ready[i] = reject_valid_q[i] && !reject_hold_q[i];
      if (reject_ready[i]) begin
        reject_pick = ERR_INDEX_W'(i);
      end
    end
    for (int i = 0; i < ERR_GRANTS; i++) begin
      reject_count += ERR_COUNT_W'(reject_valid_q[i]);
      reject_gate_head[i] = reject_valid_q[i] && reject_gates_q[i]
          && gate_head_high_q[HIGH_W'(reject_gate_thread_q[i]>>LOW_W)]
          && gate_head_low_q[reject_gate_thread_q[i][LOW_W-1:0]];
      reject_gate_owed[i] = reject_valid_q[i] && reject_gates_q[i]
          && (reject_q[i].grant.thread == grant_thread_q);
    end
  end

  assign reject_any = reject_ready != '0;

`ifndef SYNTHESIS
  logic reject_marked_held;
  logic reject_copies_same;

  always_comb begin
    reject_marked_held = 1'b1;
    reject_copies_same = 1'b1;
    for (int i = 0; i < ERR_GRANTS; i++) begin
      if (reject_valid_q[i] && reject_hold_q[i] && !reject_q[i].behind) begin
        reject_marked_held = 1'b0;
      end
      if (reject_valid_q[i] && (reject_gate_thread_q[i] != reject_q[i].grant.thread)) begin
        reject_copies_same = 1'b0;
      end
    end
  end

  `ADC_ASSERT(RejectThreadCopies, reject_copies_same)
`endif
  assign reject_out = reject_q[reject_pick_q].grant;
  assign reject_count_o = reject_count;
  assign head_gated = reject_gate_head != '0;
  assign owed_gated = reject_gate_owed != '0;

  // Next state: the taken entry is removed and the entries above it move down by one. The first
  // free entry after that takes the checked request's word in every cycle, and only its valid bit
  // follows the push, because the push comes late behind the table checks and drove every data
  // bit of the buffer as a select.
  reject_t                   reject_d       [ERR_GRANTS];
  logic    [ ERR_GRANTS-1:0] reject_valid_d;
  logic    [ ERR_GRANTS-1:0] reject_hold_d;
  logic    [ ERR_GRANTS-1:0] reject_gates_d;
  logic    [ERR_COUNT_W-1:0] reject_fill;

  always_comb begin
    for (int i = 0; i < ERR_GRANTS; i++) begin
      reject_d[i] = reject_q[i];
      reject_valid_d[i] = reject_valid_q[i];
      reject_hold_d[i] = reject_hold_q[i] && pending_i[reject_q[i].grant.thread];
      reject_gates_d[i] = reject_gates_q[i]
          || (accept_valid_i && (reject_q[i].grant.thread == accept_thread_i));
    end
    if (reject_take) begin
      for (int i = 0; i < ERR_GRANTS; i++) begin
        if (i >= int'(reject_pick_q)) begin
          if (i + 1 < ERR_GRANTS) begin
            reject_d[i] = reject_q[i+1];
            reject_valid_d[i] = reject_valid_q[i+1];
            reject_hold_d[i] = reject_hold_q[i+1] && pending_i[reject_q[i+1].grant.thread];
            reject_gates_d[i] = reject_gates_q[i+1]
                || (accept_valid_i && (reject_q[i+1].grant.thread == accept_thread_i));
          end else begin
            reject_valid_d[i] = 1'b0;
          end
        end
      end
    end
    reject_fill = reject_count - ERR_COUNT_W'(reject_take);
    for (int i = 0; i < ERR_GRANTS; i++) begin
      if (ERR_COUNT_W'(i) == reject_fill) begin
        reject_d[i]       = reject_i;
        reject_valid_d[i] = reject_push_i;
        reject_hold_d[i]  = reject_i.behind;
        reject_gates_d[i] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reject_valid_q <= '0;
      reject_hold_q  <= '0;
      reject_gates_q <= '0;
      reject_pick_q  <= '0;
    end else begin
      reject_valid_q <= reject_valid_d;
      reject_hold_q  <= reject_hold_d;
      reject_gates_q <= reject_gates_d;
      reject_pick_q  <= reject_pick;
    end
  end

  always_ff @(posedge clk_i) begin
    reject_q <= reject_d;
    for (int i = 0; i < ERR_GRANTS; i++) begin
      reject_gate_thread_q[i] <= reject_d[i].grant.thread;
    end
  end

  // Sequence numbers
  logic    seq_read;
  thread_t seq_read_thread;
  seq_t    seq_rdata;
  logic    seq_rfail;
  logic    late_valid_q;
  logic    late_own_q;
  sem_t    late_sem_q;
  thread_t late_thread_q;

  // The address is registered at the select, so the read starts from flops. A thread's number
  // is written only while it has no pending request, so no grant reads it in that cycle.
  assign seq_read = grant_valid_q && !grant_source_q[SRC_REJECT];
  assign seq_read_thread = grant_source_q[SRC_SEM] ? grant_head_q : grant_thread_q;

  adc_ram_1r1w #(
      .DEPTH(NUM_THREADS),
      .WIDTH(SEQ_W)
  ) u_seq_ram (
      .clk_i        (clk_i),
      .we_i         (seq_write_i),
      .waddr_i      (seq_thread_i),
      .wdata_i      (seq_i),
      .re_i         (seq_read),
      .raddr_i      (seq_read_thread),
      .rdata_o      (seq_rdata),
      .rparity_err_o(seq_rfail)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_valid_q  <= 1'b0;
      late_own_q    <= 1'b0;
      late_sem_q    <= '0;
      late_thread_q <= '0;
    end else begin
      late_valid_q  <= grant_live || owed_live || due_live;
      late_own_q    <= grant_live;
      late_sem_q    <= out_data.grant.sem;
      late_thread_q <= out_data.grant.thread;
    end
  end

  assign late_own_o    = late_valid_q && late_own_q;
  assign late_sem_o    = late_sem_q;
  assign late_thread_o = late_thread_q;
  assign seq_fail_o    = late_valid_q && seq_rfail;

  // Output buffer, so that no decision depends on the ready input. The numbers read for its
  // grants follow in a buffer of their own, one cycle behind, and a grant that reaches the head
  // before its number is stored takes it straight from the RAM.
  seq_read_t seq_in;
  seq_read_t seq_head;
  logic      seq_empty;
  logic      seq_bypass;
  logic      seq_push;
  logic      seq_pop;
  seq_read_t seq_out;

  assign out_pop    = sem_gnt_valid_o && sem_gnt_ready_i;
  assign seq_in     = '{fail: seq_rfail, seq: seq_rdata};
  assign seq_bypass = out_head.late_seq && seq_empty;
  assign seq_push   = late_valid_q && !(seq_bypass && out_pop);
  assign seq_pop    = out_pop && out_head.late_seq && !seq_empty;
  assign seq_out    = seq_bypass ? seq_in : seq_head;

  // Output buffer. The word is written into the free place at the write pointer in every
  // cycle unless the buffer is full, and the late push only moves the pointer and the count.
  // A push enable on every data flop lay behind the parity trees and the pop check.
  localparam int unsigned OUT_PTR_W = $clog2(OUT_GRANTS);

  out_grant_t                   out_mem_q    [OUT_GRANTS];
  logic       [  OUT_PTR_W-1:0] out_wr_ptr_q;
  logic       [  OUT_PTR_W-1:0] out_rd_ptr_q;
  logic       [OUT_COUNT_W-1:0] out_count_q;
  logic                         out_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_wr_ptr_q <= '0;
      out_rd_ptr_q <= '0;
      out_count_q  <= '0;
    end else begin
      out_wr_ptr_q <= out_wr_ptr_q + OUT_PTR_W'(out_push);
      out_rd_ptr_q <= out_rd_ptr_q + OUT_PTR_W'(out_pop);
      out_count_q  <= out_count_q + OUT_COUNT_W'(out_push) - OUT_COUNT_W'(out_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!out_full) begin
      out_mem_q[out_wr_ptr_q] <= out_data;
    end
  end

  assign out_head  = out_mem_q[out_rd_ptr_q];
  assign out_full  = out_count_q == OUT_COUNT_W'(OUT_GRANTS);
  assign out_empty = out_count_q == '0;
  assign out_count = out_count_q;

  adc_fifo #(
      .WIDTH($bits(seq_read_t)),
      .DEPTH(OUT_GRANTS)
  ) u_seq_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (seq_push),
      .data_i (seq_in),
      .pop_i  (seq_pop),
      // It never holds more entries than the output buffer.
      /* verilator lint_off PINCONNECTEMPTY */
      .full_o (),
      .count_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .data_o (seq_head),
      .empty_o(seq_empty)
  );

  always_comb begin
    sem_gnt_data_o = out_head.grant;
    if (out_head.late_seq) begin
      sem_gnt_data_o.seq = seq_out.seq;
      if (seq_out.fail) begin
        sem_gnt_data_o.status = GNT_ERR_PARITY;
      end
    end
  end

  assign sem_gnt_valid_o = !out_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_count_o <= 1'b0;
    end else begin
      grant_count_o <= out_pop && (sem_gnt_data_o.status == GNT_OK);
    end
  end

  `ADC_HANDSHAKE(GrantHeld, sem_gnt_valid_o, sem_gnt_ready_i, sem_gnt_data_o)
  `ADC_KNOWN(GrantKnown, sem_gnt_valid_o, sem_gnt_data_o)
  `ADC_ASSERT(OneGrantPerCycle, $onehot0({grant_live, reject_take, owed_live, due_live}))
  `ADC_COVER(DuePerformed, due_live)
  `ADC_ASSERT(OneSource, grant_valid_q |-> $onehot(grant_source_q))
  `ADC_NEVER(RejectFromEmpty, reject_take && !reject_valid_q[reject_pick_q])
  `ADC_NEVER(RejectHeldTaken, reject_take && reject_hold_q[reject_pick_q])
  `ADC_NEVER(RejectGap, ((reject_valid_q >> 1) & ~reject_valid_q) != '0)
  `ADC_NEVER(RejectHeldUnmarked, (reject_valid_q & reject_hold_q) != '0 && !reject_marked_held)
  // An entry that a later request of its thread waits for is never held, so it leaves without
  // any further request being taken.
  `ADC_NEVER(RejectGatingHeld, (reject_valid_q & reject_gates_q & reject_hold_q) != '0)
  `ADC_ASSERT(GateHeadCopies,
              (gate_head_high_q == grant_head_high_q) && (gate_head_low_q == grant_head_low_q))
  `ADC_NEVER(GatedGrantPerformed, (grant_live && head_gated) || (owed_live && owed_gated))
  `ADC_COVER(RejectPassesHeld, reject_take && (reject_hold_q != '0))
  `ADC_COVER(GrantWaitsForReject, grant_valid_q && grant_source_q[SRC_SEM] && head_gated)
  `ADC_NEVER(GrantOfOwned, grant_pop && owned_i[grant_sem_q])
  `ADC_ASSERT(HeadSelect, grant_head_sel == (NUM_THREADS'(1) << grant_head_q))

`ifndef SYNTHESIS
  // The moved flag of the selected entry says exactly whether its head differs from the one
  // read at the select, and the select of the head reads the same liveness as the number.
  logic [NUM_SEMS-1:0] head_kept;

  always_comb begin
    for (int s = 0; s < NUM_SEMS; s++) begin
      head_kept[s] = head_i[s] == grant_head_q;
    end
  end

  `ADC_ASSERT(
      HeadMovedExact,
      (grant_valid_q && grant_source_q[SRC_SEM] && ((waiting_i & grant_sem_hot_q) != '0)) |-> (((head_moved_i & grant_sem_hot_q) != '0) == ((head_kept & grant_sem_hot_q) == '0)))
  `ADC_ASSERT(HeadLiveRead, head_live == (queued_i[grant_head_q] && !ends_now(grant_head_q, end_i)))
`endif
  `ADC_NEVER(RejectOverflow, reject_push_i && (reject_count_o == ERR_COUNT_W'(ERR_GRANTS)))
  `ADC_NEVER(OutPushFull, out_push && out_full)
  `ADC_NEVER(OutPopEmpty, out_pop && out_empty)
  `ADC_NEVER(LateSeqMissing, !out_empty && seq_bypass && !late_valid_q)
  `ADC_NEVER(
      SeqWrittenAtGrant,
      seq_write_i && (grant_live || owed_live || due_live) && (seq_read_thread == seq_thread_i))

  // A semaphore selected in the cycle its entry first fails parity is never popped, and an entry
  // that failed in the previous cycle is not selected
  `ADC_NEVER(PopAfterFailedSelect, grant_pop && ((parity_seen_q & grant_sem_hot_q) != '0))
  `ADC_NEVER(FailedEntryPicked, sem_valid && parity_seen_q[sem_pick])

  `ADC_COVER(FailingEntryPicked, select_go && source_pick[SRC_SEM] && parity_fail_i[sem_pick])
  `ADC_COVER(CancelledHeadDropped, grant_pop && !grant_live)
  `ADC_COVER(SlotGivenUp, grant_valid_q && grant_source_q[SRC_SEM] && !grant_pop)
  `ADC_COVER(SeqFromBuffer, out_pop && out_head.late_seq && !seq_empty)
  `ADC_COVER(SeqParityGrant, seq_fail_o)

endmodule
