// Compare port and re-tag inserter of the order tracker. A packet handed over by the
// release engine is placed into its new domain in two cycles: I0 matches every linked
// entry of the domain against the packet's stamp and registers the predecessor and the
// head, and I1 writes the links. The flush borrows the compare port to find a head.
module adc_trk_rtg
  import adc_pkg::*;
  import adc_trk_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input entry_t       table_i [NUM_THREADS],
    input link_flight_t flight_i,

    input  logic    start_i,
    input  thread_t start_thread_i,
    input  domain_t start_domain_i,
    input  stamp_t  start_stamp_i,
    output logic    ready_o,

    input  logic    find_i,
    input  domain_t find_domain_i,
    output logic    find_ready_o,
    output logic    found_valid_o,
    output logic    found_o,
    output thread_t found_thread_o,

    output hold_t         hold_o,
    output insert_event_t insert_o,
    output hold_t         written_o,
    output side_write_t   side_o,
    input  logic          side_ready_i
);

  `include "adc_assert.svh"

  typedef enum logic [2:0] {
    IDLE,
    INSERT_MATCH,
    INSERT_WRITE,
    FIND_MATCH,
    FIND_DONE
  } state_e;

  state_e       state_q;
  state_e       state_d;
  thread_t      thread_q;
  domain_t      domain_q;
  // Synthesis would merge these equal registers without the attribute.
  (* dont_touch = "true" *)domain_t      hold_domain_q;
  (* dont_touch = "true" *)domain_t      written_domain_q;
  (* dont_touch = "true" *)domain_t      side_domain_q;
  stamp_t       stamp_q;
  logic         pred_found_q;
  thread_t      pred_q;
  thread_mask_t pred_hot_q;
  logic         head_found_q;
  thread_t      head_q;
  thread_mask_t head_hot_q;

  // Compare port: predecessor and head of the domain, from flops
  thread_mask_t pred_match;
  thread_mask_t head_match;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      // Only some fields of this entry are read here.
      /* verilator lint_off UNUSEDSIGNAL */
      entry_t entry;
      /* verilator lint_on UNUSEDSIGNAL */
      logic   member;
      entry = table_i[t];
      member = entry.linked && (entry.domain == domain_q);
      pred_match[t] = member && stamp_older(entry.stamp, stamp_q) &&
          (entry.tail || !stamp_older(entry.succ_stamp, stamp_q));
      head_match[t] = (member && entry.head) ||
          (flight_i.valid && flight_i.head && (flight_i.domain == domain_q) &&
           (flight_i.thread == thread_t'(t)));
    end
  end

  // Links written in I1
  // The predecessor's entry and the head's stamp are selected by the one-hot match vectors,
  // as an AND-OR over all entries, so that no decoder of the binary thread sits in front of
  // the insertion's turn and tail.
  // Only some fields of this entry are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t pred_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  stamp_t head_stamp;
  logic   needs_side;
  logic   write_done;

  always_comb begin
    pred_entry = '0;
    head_stamp = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      pred_entry = pred_entry | (table_i[t] & {$bits(entry_t) {pred_hot_q[t]}});
      head_stamp = head_stamp | (table_i[t].stamp & {STAMP_W{head_hot_q[t]}});
    end
  end

  assign needs_side = pred_found_q ? pred_entry.tail : !head_found_q;
  assign write_done = (state_q == INSERT_WRITE) && (!needs_side || side_ready_i);

  always_comb begin
    insert_o        = '0;
    insert_o.valid  = write_done;
    insert_o.thread = thread_q;
    insert_o.domain = domain_q;
    insert_o.stamp  = stamp_q;
    if (pred_found_q) begin
      insert_o.next       = pred_entry.next;
      insert_o.next_valid = pred_entry.next_valid && !pred_entry.tail;
      insert_o.succ_stamp = pred_entry.succ_stamp;
      insert_o.tail       = pred_entry.tail;
      insert_o.turn       = pred_entry.turn && pred_entry.passed;
      insert_o.has_pred   = 1'b1;
      insert_o.pred       = pred_q;
    end else if (head_found_q) begin
      insert_o.next         = head_q;
      insert_o.next_valid   = 1'b1;
      insert_o.succ_stamp   = head_stamp;
      insert_o.head         = 1'b1;
      insert_o.turn         = 1'b1;
      insert_o.has_old_head = 1'b1;
      insert_o.old_head     = head_q;
    end else begin
      insert_o.head = 1'b1;
      insert_o.tail = 1'b1;
      insert_o.turn = 1'b1;
    end
  end

  always_comb begin
    side_o             = '0;
    side_o.valid       = write_done && needs_side;
    side_o.domain      = side_domain_q;
    side_o.entry.valid = 1'b1;
    side_o.entry.tail  = thread_q;
    written_o.valid    = write_done;
    written_o.domain   = written_domain_q;
  end

  // Ready from the state alone, because the commit that starts an insertion comes late in its
  // cycle. A new insertion therefore starts one cycle after the previous write at the earliest.
  assign ready_o = (state_q == IDLE) || (state_q == FIND_DONE);
  assign find_ready_o = find_i && (state_q == IDLE) && !start_i;
  assign found_valid_o = state_q == FIND_DONE;
  assign found_o = head_found_q;
  assign found_thread_o = head_q;
  assign hold_o.valid = (state_q == INSERT_MATCH) || (state_q == INSERT_WRITE);
  // The hold, the written notice and the side write each use their own copy of the domain,
  // loaded only for insertions. The commit's domain compares then wait neither for the buffers
  // of the compare port nor for the pick's compare per thread.
  assign hold_o.domain = hold_domain_q;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      IDLE: begin
        if (start_i) state_d = INSERT_MATCH;
        else if (find_i) state_d = FIND_MATCH;
      end
      INSERT_MATCH: state_d = INSERT_WRITE;
      INSERT_WRITE: begin
        if (write_done) state_d = IDLE;
      end
      FIND_MATCH: state_d = FIND_DONE;
      FIND_DONE: state_d = start_i ? INSERT_MATCH : IDLE;
      default: state_d = IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= IDLE;
      thread_q         <= '0;
      domain_q         <= '0;
      hold_domain_q    <= '0;
      written_domain_q <= '0;
      side_domain_q    <= '0;
      stamp_q          <= '0;
      pred_found_q     <= 1'b0;
      pred_q           <= '0;
      pred_hot_q       <= '0;
      head_found_q     <= 1'b0;
      head_q           <= '0;
      head_hot_q       <= '0;
    end else begin
      state_q <= state_d;
      if (start_i && ready_o) begin
        thread_q         <= start_thread_i;
        domain_q         <= start_domain_i;
        hold_domain_q    <= start_domain_i;
        written_domain_q <= start_domain_i;
        side_domain_q    <= start_domain_i;
        stamp_q          <= start_stamp_i;
      end else if (find_ready_o) begin
        domain_q <= find_domain_i;
      end
      if ((state_q == INSERT_MATCH) || (state_q == FIND_MATCH)) begin
        pred_found_q <= (state_q == INSERT_MATCH) && (pred_match != '0);
        pred_q       <= onehot_index(pred_match);
        pred_hot_q   <= pred_match;
        head_found_q <= head_match != '0;
        head_q       <= onehot_index(head_match);
        head_hot_q   <= head_match;
      end
    end
  end

  `ADC_NEVER(StartWhileBusy, start_i && !ready_o)
  `ADC_NEVER(HoldCopyDiffers, hold_o.valid && (hold_domain_q != domain_q))
  `ADC_NEVER(DomainCopiesDiffer,
             (written_domain_q != hold_domain_q) || (side_domain_q != hold_domain_q))
  `ADC_ASSERT(OnePredecessor, (state_q == INSERT_MATCH) |-> $onehot0(pred_match))
  `ADC_ASSERT(OneHead, ((state_q == INSERT_MATCH) || (state_q == FIND_MATCH)) |-> $onehot0
                       (head_match))
  `ADC_NEVER(PredHotDiffers, pred_found_q && (pred_hot_q != (thread_mask_t'(1) << pred_q)))
  `ADC_NEVER(HeadHotDiffers, head_found_q && (head_hot_q != (thread_mask_t'(1) << head_q)))
  `ADC_NEVER(InsertedTwice, (state_q == INSERT_MATCH) && table_i[thread_q].linked)
  `ADC_COVER(CoverInsertHead, write_done && !pred_found_q && head_found_q)
  `ADC_COVER(CoverInsertTail, write_done && pred_found_q && pred_entry.tail)

endmodule
