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
  release_t             store_q      [DEPTH];
  release_t             store_wdata  [DEPTH];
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
  record_t              out_lo_q;
  record_t              out_lo_d;
  record_t              out_hi_q;
  record_t              out_hi_d;
  logic                 out_pair_q;
  logic                 out_pair_d;

  logic     [      1:0] accept;
  logic     [      1:0] push_count;
  logic     [      1:0] pop_count;
  release_t             head_release;
  release_t             next_release;
  logic                 head_avail;
  logic                 next_avail;
  ncopies_t             head_left;
  ncopies_t             next_total;
  logic                 head_done;
  logic                 next_done;
  copy_t                cursor_next;
  logic                 beat_fire;

  // Intake
  always_comb begin
    accept     = rel_valid_i & {2{rel_ready_q}};
    push_count = 2'(accept[0]) + 2'(accept[1]);
  end

  // First two releases in line
  always_comb begin
    head_release = (count_q != '0) ? store_q[read_ptr_q] : rel_i[0];
    head_avail   = (count_q != '0) || accept[0];
    if (count_q > count_t'(1)) begin
      next_release = store_q[ptr_t'(read_ptr_q+1'b1)];
      next_avail   = 1'b1;
    end else if (count_q == count_t'(1)) begin
      next_release = rel_i[0];
      next_avail   = accept[0];
    end else begin
      next_release = rel_i[1];
      next_avail   = accept[1];
    end
  end

  // Beat packing
  always_comb begin
    head_left  = record_total(head_release.status, head_release.copies) - ncopies_t'(cursor_q);
    next_total = record_total(next_release.status, next_release.copies);
    out_lo_d   = make_record(head_release, cursor_q, head_left == ncopies_t'(1));

    if (head_left > ncopies_t'(1)) begin
      out_hi_d    = make_record(head_release, copy_t'(cursor_q + 1'b1), head_left == ncopies_t'(2));
      out_pair_d  = 1'b1;
      head_done   = (head_left == ncopies_t'(2));
      next_done   = 1'b0;
      cursor_next = head_done ? '0 : copy_t'(cursor_q + 2'd2);
    end else begin
      out_hi_d    = next_avail ? make_record(next_release, '0, next_total == ncopies_t'(1)) : '0;
      out_pair_d  = next_avail;
      head_done   = 1'b1;
      next_done   = next_avail && (next_total == ncopies_t'(1));
      cursor_next = (next_avail && !next_done) ? copy_t'(1) : '0;
    end

    // Ingress releases are always a single record
    if (BUILD == BUILD_INGRESS) begin
      cursor_next = '0;
    end
  end

  // Store and output control
  always_comb begin
    out_load    = head_avail && (!out_valid_q || m_enq_tready_i);
    out_valid_d = out_valid_q ? (!m_enq_tready_i || head_avail) : head_avail;
    pop_count   = out_load ? (2'(head_done) + 2'(next_done)) : 2'd0;
    cursor_d    = out_load ? cursor_next : cursor_q;

    count_d     = count_q + count_t'(push_count) - count_t'(pop_count);
    read_ptr_d  = read_ptr_q + ptr_t'(pop_count);
    write_ptr_d = write_ptr_q + ptr_t'(push_count);
    rel_ready_d = (count_d <= READY_LIMIT);

    // Every accepted release is written, even one that leaves in this cycle's beat,
    // because the pointers then stay a plain queue.
    store_we    = '0;
    for (int i = 0; i < DEPTH; i++) begin
      store_wdata[i] = rel_i[0];
    end
    if (accept[0]) begin
      store_we[write_ptr_q]    = 1'b1;
      store_wdata[write_ptr_q] = rel_i[0];
    end
    if (accept[1]) begin
      store_we[ptr_t'(write_ptr_q+1'b1)]    = 1'b1;
      store_wdata[ptr_t'(write_ptr_q+1'b1)] = rel_i[1];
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
    end else begin
      read_ptr_q  <= read_ptr_d;
      write_ptr_q <= write_ptr_d;
      count_q     <= count_d;
      cursor_q    <= cursor_d;
      rel_ready_q <= rel_ready_d;
      out_valid_q <= out_valid_d;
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
    if (out_load) begin
      out_lo_q <= out_lo_d;
      out_hi_q <= out_hi_d;
    end
  end

  // Outputs
  assign rel_ready_o    = rel_ready_q;
  assign m_enq_tvalid_o = out_valid_q;
  assign m_enq_tdata_o  = {out_hi_q, out_lo_q};
  assign m_enq_tkeep_o  = {{RECORD_BYTES{out_pair_q}}, {RECORD_BYTES{1'b1}}};
  assign beat_fire      = out_valid_q && m_enq_tready_i;

  // Record counters
  always_comb begin
    for (int s = 0; s < REC_STATUS_KINDS; s++) begin
      rec_count_o[s] = 2'(beat_fire && (out_lo_q.status == rec_status_e'(s)))
                     + 2'(beat_fire && out_pair_q && (out_hi_q.status == rec_status_e'(s)));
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
  `ADC_NEVER(a_hi_without_lo, m_enq_tvalid_o && !out_pair_q && (out_hi_q != '0))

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
