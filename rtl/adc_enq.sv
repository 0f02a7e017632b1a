// Enqueue arbiter. Releases from the tracker are queued in a small store and
// expanded into one 64-bit record per copy, and the next two records in line
// are packed into the registered output beat whenever that register is free.
// The store and the releases offered in the current cycle are treated as one
// queue, so a release that finds the store empty goes straight into the beat.
module adc_enq
  import adc_pkg::*;
#(
    parameter build_e      BUILD = BUILD_INGRESS,
    parameter int unsigned DEPTH = 8
) (
    input logic clk_i,
    // The assertion macros read rst_ni in their disable condition, which is not a flop.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Releases from the tracker
    input  logic     [1:0] rel_valid_i,
    output logic           rel_ready_o,
    input  release_t       rel_i      [2],

    // Records to the queue manager
    output logic                   m_enq_tvalid_o,
    input  logic                   m_enq_tready_i,
    output logic [     AXIS_W-1:0] m_enq_tdata_o,
    output logic [AXIS_KEEP_W-1:0] m_enq_tkeep_o,

    // Records per status in this cycle's beat
    output logic [1:0] rec_count_o[REC_STATUS_KINDS]
);

  `include "adc_assert.svh"

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned RECORD_BYTES = RECORD_W / 8;
  localparam logic [COUNT_W-1:0] READY_LIMIT = COUNT_W'(DEPTH - 2);

  typedef logic [COPY_W-1:0] copy_t;
  typedef logic [NCOPIES_W-1:0] ncopies_t;
  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  if ((DEPTH < 4) || ((DEPTH & (DEPTH - 1)) != 0)) begin : gen_depth_check
    $error("adc_enq: DEPTH must be a power of two and at least 4");
  end

  // Records a release expands into
  function automatic ncopies_t record_total(rec_status_e status, ncopies_t copies);
    if ((BUILD == BUILD_EGRESS) && (status == REC_ENQUEUE)) begin
      return copies;
    end
    return ncopies_t'(1);
  endfunction

  // One record of a release. The copy count is read by record_total only.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic record_t make_record(release_t release_entry, copy_t copy, logic last);
    record_t record;
    record.reserved = 1'b0;
    record.status   = release_entry.status;
    record.cls      = release_entry.cls;
    record.length   = release_entry.length;
    record.handle   = release_entry.handle;
    if (release_entry.status == REC_ENQUEUE) begin
      record.queue = release_entry.queues[copy];
      record.copy  = copy;
      record.last  = last;
    end else begin
      record.queue = '0;
      record.copy  = '0;
      record.last  = 1'b1;
    end
    return record;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Release store
  release_t             store_q           [DEPTH];
  release_t             store_wdata       [DEPTH];
  logic     [DEPTH-1:0] store_we;
  ptr_t                 read_ptr_q;
  ptr_t                 read_ptr_d;
  ptr_t                 write_ptr_q;
  ptr_t                 write_ptr_d;
  count_t               count_q;
  count_t               count_d;
  copy_t                cursor_q;
  copy_t                cursor_d;
  logic                 rel_ready_q;
  logic                 rel_ready_d;

  // Output beat
  logic                 out_valid_q;
  logic                 out_valid_d;
  logic                 out_load;
  logic                 out_take_q;
  record_t              out_lo_new_q;
  record_t              out_lo_old_q;
  record_t              out_lo;
  record_t              out_lo_d;
  record_t              out_hi_new_q;
  record_t              out_hi_old_q;
  record_t              out_hi;
  record_t              out_hi_d;
  logic                 out_pair_q;
  logic                 out_pair_d;

  logic     [      1:0] accept;
  logic     [      1:0] push_count;
  logic     [      1:0] pop_count;
  logic                 store_empty;
  logic                 store_two;
  logic                 out_free;
  logic                 head_avail;
  logic                 head_done;
  logic                 next_done;
  logic                 beat_fire;

  // Store side, all from registers
  release_t             store_head;
  release_t             store_next;
  ncopies_t             store_left;
  logic                 store_multi;
  logic                 store_head_two;
  logic                 store_next_single;
  record_t              store_lo;
  record_t              store_hi_head;
  record_t              store_hi_next;
  record_t              store_hi;

  // Release side, straight from the tracker
  ncopies_t             rel_total         [    2];
  logic     [      1:0] rel_single;
  logic                 rel_multi;
  logic                 rel_two;
  record_t              rel_record        [    2];
  record_t              rel_record_next;

  // Next-state alternatives
  count_t               count_next        [    4] [4];
  logic                 ready_next        [    4] [4];
  ptr_t                 read_ptr_next     [    4];
  ptr_t                 write_ptr_next    [    4];

  // Intake
  always_comb begin
    accept     = rel_valid_i & {2{rel_ready_q}};
    push_count = 2'(accept[0]) + 2'(accept[1]);
  end

  // The tracker's valid and release data come late in the cycle, as a release that fails
  // its parity check is withheld. Every alternative is therefore built from the store and
  // from each offered release on its own, and the late signals only pick among them at the
  // end. With the store empty the cursor is zero, so a release's own copy count stands in
  // for the records left.

  // Store candidates
  always_comb begin
    store_empty       = (count_q == '0);
    store_two         = (count_q > count_t'(1));
    store_head        = store_q[read_ptr_q];
    store_next        = store_q[ptr_t'(read_ptr_q+1'b1)];
    store_left        = record_total(store_head.status, store_head.copies) - ncopies_t'(cursor_q);
    store_multi       = (store_left > ncopies_t'(1));
    store_head_two    = (store_left == ncopies_t'(2));
    store_next_single = (record_total(store_next.status, store_next.copies) == ncopies_t'(1));
    store_lo          = make_record(store_head, cursor_q, store_left == ncopies_t'(1));
    store_hi_head     = make_record(store_head, copy_t'(cursor_q + 1'b1), store_head_two);
    store_hi_next     = make_record(store_next, '0, store_next_single);
    store_hi          = store_multi ? store_hi_head : store_hi_next;
  end

  // Release candidates
  always_comb begin
    for (int r = 0; r < 2; r++) begin
      rel_total[r]  = record_total(rel_i[r].status, rel_i[r].copies);
      rel_single[r] = (rel_total[r] == ncopies_t'(1));
      rel_record[r] = make_record(rel_i[r], '0, rel_single[r]);
    end
    rel_multi       = (rel_total[0] > ncopies_t'(1));
    rel_two         = (rel_total[0] == ncopies_t'(2));
    rel_record_next = make_record(rel_i[0], copy_t'(1), rel_two);
  end

  // Counter and pointer alternatives
  always_comb begin
    for (int p = 0; p < 4; p++) begin
      for (int q = 0; q < 4; q++) begin
        count_next[p][q] = count_q - count_t'(p) + count_t'(q);
        ready_next[p][q] = (count_next[p][q] <= READY_LIMIT);
      end
      read_ptr_next[p]  = read_ptr_q + ptr_t'(p);
      write_ptr_next[p] = write_ptr_q + ptr_t'(p);
    end
  end

  // Beat packing
  always_comb begin
    out_free   = !out_valid_q || m_enq_tready_i;
    head_avail = !store_empty || accept[0];
    out_load   = head_avail && out_free;

    if (store_empty) begin
      out_lo_d   = rel_record[0];
      out_hi_d   = rel_multi ? rel_record_next : rel_record[1];
      out_pair_d = rel_multi || accept[1];
      head_done  = !rel_multi || rel_two;
      next_done  = !rel_multi && accept[1] && rel_single[1];
    end else begin
      out_lo_d   = store_lo;
      out_hi_d   = (store_multi || store_two) ? store_hi : rel_record[0];
      out_pair_d = store_multi || store_two || accept[0];
      head_done  = !store_multi || store_head_two;
      next_done  = !store_multi && (store_two ? store_next_single : (accept[0] && rel_single[0]));
    end

    // Ingress releases are always a single record
    cursor_d = cursor_q;
    if (BUILD == BUILD_INGRESS) begin
      cursor_d = out_load ? '0 : cursor_q;
    end else if (out_load) begin
      if (store_empty) begin
        if (rel_multi) begin
          cursor_d = rel_two ? '0 : copy_t'(2);
        end else begin
          cursor_d = (accept[1] && !rel_single[1]) ? copy_t'(1) : '0;
        end
      end else if (store_multi) begin
        cursor_d = store_head_two ? '0 : copy_t'(cursor_q + 2'd2);
      end else if (store_two) begin
        cursor_d = store_next_single ? '0 : copy_t'(1);
      end else begin
        cursor_d = (accept[0] && !rel_single[0]) ? copy_t'(1) : '0;
      end
    end
  end

  // Store and output control
  always_comb begin
    out_valid_d = out_valid_q ? (!m_enq_tready_i || head_avail) : head_avail;
    pop_count   = out_load ? (2'(head_done) + 2'(next_done)) : 2'd0;

    count_d     = count_next[pop_count][push_count];
    rel_ready_d = ready_next[pop_count][push_count];
    read_ptr_d  = read_ptr_next[pop_count];
    write_ptr_d = write_ptr_next[push_count];

    // Every accepted release is written, even one that leaves in this cycle's beat,
    // because the pointers then stay a plain queue. The two entries at the write pointer
    // are free whenever we are ready, so they take the offered releases in every such
    // cycle, valid or not. The late valid then reaches the counters and the beat but no
    // write enable.
    for (int i = 0; i < DEPTH; i++) begin
      store_wdata[i] = (ptr_t'(i) == ptr_t'(write_ptr_q + 1'b1)) ? rel_i[1] : rel_i[0];
      store_we[i]    = rel_ready_q && ((ptr_t'(i) == write_ptr_q)
                    || (ptr_t'(i) == ptr_t'(write_ptr_q + 1'b1)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
      cursor_q    <= '0;
      rel_ready_q <= 1'b0;
      out_valid_q <= 1'b0;
      out_pair_q  <= 1'b0;
      out_take_q  <= 1'b0;
    end else begin
      read_ptr_q  <= read_ptr_d;
      write_ptr_q <= write_ptr_d;
      count_q     <= count_d;
      cursor_q    <= cursor_d;
      rel_ready_q <= rel_ready_d;
      out_valid_q <= out_valid_d;
      out_take_q  <= out_free;
      if (out_load) begin
        out_pair_q <= out_pair_d;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (store_we[i]) begin
        store_q[i] <= store_wdata[i];
      end
    end
    // The records are loaded in every cycle into both candidates, and the port's late ready
    // reaches only the select flop. The new pair takes the packed records and the old pair
    // keeps the beat as it is shown now, so the beat is the new pair after a free cycle.
    out_lo_new_q <= out_lo_d;
    out_hi_new_q <= out_hi_d;
    out_lo_old_q <= out_lo;
    out_hi_old_q <= out_hi;
  end

  assign out_lo         = out_take_q ? out_lo_new_q : out_lo_old_q;
  assign out_hi         = out_take_q ? out_hi_new_q : out_hi_old_q;

  // Outputs
  assign rel_ready_o    = rel_ready_q;
  assign m_enq_tvalid_o = out_valid_q;
  // The upper record is cleared here rather than at load, as a beat of one record
  // leaves whatever the register took in its upper half.
  assign m_enq_tdata_o  = {out_hi & {RECORD_W{out_pair_q}}, out_lo};
  assign m_enq_tkeep_o  = {{RECORD_BYTES{out_pair_q}}, {RECORD_BYTES{1'b1}}};
  assign beat_fire      = out_valid_q && m_enq_tready_i;

  // Record counters
  always_comb begin
    for (int s = 0; s < REC_STATUS_KINDS; s++) begin
      rec_count_o[s] = 2'(beat_fire && (out_lo.status == rec_status_e'(s)))
                     + 2'(beat_fire && out_pair_q && (out_hi.status == rec_status_e'(s)));
    end
  end

  // Assertions
`ifndef SYNTHESIS
  release_t rel_first;
  assign rel_first = rel_i[0];

  `ADC_HANDSHAKE(a_enq_hold, m_enq_tvalid_o, m_enq_tready_i, {m_enq_tdata_o, m_enq_tkeep_o})
  `ADC_KNOWN(a_enq_known, m_enq_tvalid_o, {m_enq_tdata_o, m_enq_tkeep_o})
  `ADC_HANDSHAKE(a_rel_hold, rel_valid_i[0], rel_ready_o, rel_first)
  `ADC_KNOWN(a_rel0_known, rel_valid_i[0], rel_i[0])
  `ADC_KNOWN(a_rel1_known, rel_valid_i[1], rel_i[1])
  `ADC_NEVER(a_rel_pair_order, rel_valid_i[1] && !rel_valid_i[0])
  `ADC_NEVER(a_store_overflow,
             (COUNT_W + 1)'(count_q) + (COUNT_W + 1)'(push_count) > (COUNT_W + 1)'(DEPTH))
  `ADC_NEVER(a_store_underflow,
             (COUNT_W + 1)'(count_q) + (COUNT_W + 1)'(push_count) < (COUNT_W + 1)'(pop_count))
  `ADC_NEVER(a_cursor_idle, (count_q == '0) && (cursor_q != '0))
  // Ready means two free entries at the write pointer, which the store writes unchecked
  `ADC_NEVER(a_ready_room, rel_ready_q && (count_q > READY_LIMIT))

  logic [1:0] release_bad;
  always_comb begin
    for (int r = 0; r < 2; r++) begin
      if (BUILD == BUILD_EGRESS) begin
        release_bad[r] = (rel_i[r].status == REC_ENQUEUE)
            && ((rel_i[r].copies == '0) || (rel_i[r].copies > ncopies_t'(MAX_COPIES)));
      end else begin
        release_bad[r] = (rel_i[r].status == REC_ENQUEUE)
            && (rel_i[r].queues[0] >= queue_t'(build_queues(BUILD)));
      end
    end
  end

  `ADC_NEVER(a_release_range, |(accept & release_bad))
`endif

  `ADC_COVER(c_pair_beat, beat_fire && out_pair_q)
  `ADC_COVER(c_cut_through, out_load && (count_q == '0))
  `ADC_COVER(c_two_releases, accept == 2'b11)
  `ADC_COVER(c_store_not_ready, !rel_ready_o && rel_valid_i[0])
  `ADC_COVER(c_copies_split, out_load && (cursor_q != '0))

endmodule
