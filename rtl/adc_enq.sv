// Enqueue arbiter. Releases from the tracker are queued in a small store and
// expanded into one 64-bit record per copy, and the next two records in line
// are packed into the registered output beat whenever that register is free.
// The store and the releases offered in the current cycle are treated as one
// queue, so a release that finds the store empty goes straight into the beat.
module adc_enq
  import adc_pkg::*;
#(
    parameter build_e      BUILD  = BUILD_INGRESS,
    parameter int unsigned DEPTH  = 8,
    parameter int unsigned OFFERS = 5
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

    // Every first release the tracker could offer in this cycle, and its late one-hot pick
    input logic     [       1:0] offer_valid_i[OFFERS],
    input release_t              offer_i      [OFFERS],
    input logic     [OFFERS-1:0] offer_pick_i,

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
  release_t             store_q           [ DEPTH];
  release_t             store_wdata       [ DEPTH];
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

  (* keep *)logic     [      1:0] accept;
  logic     [      1:0] push_count;
  logic                 store_empty;
  logic                 store_two;
  logic                 out_free;
  logic                 head_avail;
  logic                 head_done;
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
  ncopies_t             rel_total         [     2];
  logic     [      1:0] rel_single;
  logic                 rel_multi;
  logic                 rel_two;
  record_t              rel_record        [     2];

  // Second copy of a release from an empty store, kept beside the lower record
  logic                 hi_copy_q;
  queue_t               hi_queue_q;
  logic                 hi_last_q;
  record_t              out_hi_new;

  // Store head as the control sees it, read through its own pointer copy
  (* dont_touch = "true" *)ptr_t                 read_ptr_ctrl_q;
  ncopies_t             entry_total       [ DEPTH];
  ncopies_t             ctrl_left;
  logic                 ctrl_multi;
  logic                 ctrl_head_two;
  logic                 ctrl_next_single;

  // Early parts of the next state, from registers and the port's ready
  logic                 store_flow;
  logic     [      1:0] pop_early;
  (* keep *)count_t               count_around      [     5];
  (* keep *)logic                 ready_around      [     5];
  (* keep *)ptr_t                 read_ptr_around   [     5];
  (* keep *)count_t               count_plus        [     3];
  (* keep *)logic                 ready_plus        [     3];
  (* keep *)ptr_t                 read_ptr_plus     [     3];

  // Next state for every offer of the tracker
  logic     [      2:0] count_sel         [OFFERS];
  logic     [      2:0] read_sel          [OFFERS];
  logic     [      2:0] write_sel         [OFFERS];
  (* keep *)count_t               count_offer       [OFFERS];
  (* keep *)logic                 ready_offer       [OFFERS];
  (* keep *)ptr_t                 read_ptr_offer    [OFFERS];
  (* keep *)ptr_t                 write_ptr_offer   [OFFERS];

  // Intake
  assign accept     = rel_valid_i & {2{rel_ready_q}};
  assign push_count = 2'(accept[0]) + 2'(accept[1]);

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
    rel_multi = (rel_total[0] > ncopies_t'(1));
    rel_two   = (rel_total[0] == ncopies_t'(2));
  end

  // The control reads the head's copy count through a pointer copy of its own, because
  // the data read of the head puts a load of over a hundred gates on read_ptr_q.
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      entry_total[i] = record_total(store_q[i].status, store_q[i].copies);
    end
    ctrl_left        = entry_total[read_ptr_ctrl_q] - ncopies_t'(cursor_q);
    ctrl_multi       = (ctrl_left > ncopies_t'(1));
    ctrl_head_two    = (ctrl_left == ncopies_t'(2));
    ctrl_next_single = (entry_total[ptr_t'(read_ptr_ctrl_q+1'b1)] == ncopies_t'(1));
  end

  // Early next states
  always_comb begin
    out_free = !out_valid_q || m_enq_tready_i;
    store_flow = !store_empty && out_free;
    head_done = !ctrl_multi || ctrl_head_two;
    pop_early  = 2'(store_flow && head_done)
               + 2'(store_flow && !ctrl_multi && store_two && ctrl_next_single);
    for (int j = 0; j < 5; j++) begin
      count_around[j]    = count_q + count_t'(j) - count_t'(2);
      ready_around[j]    = (count_around[j] <= READY_LIMIT);
      read_ptr_around[j] = read_ptr_q + ptr_t'(j);
    end
    // The store head decides pop_early late in the cycle, so it picks among values made
    // from the counters alone rather than feeding an adder.
    for (int k = 0; k < 3; k++) begin
      count_plus[k]    = count_around[k+2-int'(pop_early)];
      ready_plus[k]    = ready_around[k+2-int'(pop_early)];
      read_ptr_plus[k] = read_ptr_around[k+int'(pop_early)];
    end
  end

  // An accepted release stays in the store unless it leaves in this cycle's beat, and
  // leave_of gives the data half of that test. A release that stays moves the count up by
  // one, and one that leaves moves the read pointer.
  function automatic logic [1:0] leave_of(ncopies_t first_total, logic empty, logic free,
                                          logic head_multi, logic two, logic second_single);
    logic [1:0] leave_late;
    if (empty) begin
      leave_late[0] = free && (first_total <= ncopies_t'(2));
      leave_late[1] = free && (first_total <= ncopies_t'(1)) && second_single;
    end else begin
      leave_late[0] = free && !head_multi && !two && (first_total == ncopies_t'(1));
      leave_late[1] = 1'b0;
    end
    return leave_late;
  endfunction

  // The tracker's pick of its slot waits for the record parity, so we work out the next
  // count, pointers and ready for each release it could offer, and the pick only chooses
  // among them at the end. The picks below are one-hot choices of the number of releases
  // that stay (count), leave (read pointer) and are written (write pointer). An empty store
  // lets the second release leave only behind the first, so leave_late is never 2'b10. A
  // second release without a first stays.
  always_comb begin
    for (int a = 0; a < OFFERS; a++) begin
      logic [1:0] take;
      logic [1:0] leave_late;
      take = offer_valid_i[a] & {2{rel_ready_q}};
      leave_late = leave_of(
        record_total(
          offer_i[a].status, offer_i[a].copies
        ),
        store_empty,
        out_free,
        ctrl_multi,
        store_two,
        rel_single[1]
      );
      count_sel[a][2] = take[1] && take[0] && !leave_late[0];
      count_sel[a][1] = (take[0] && !take[1] && !leave_late[0])
          || (take[1] && take[0] && leave_late[0] && !leave_late[1])
          || (take[1] && !take[0]);
      count_sel[a][0] = !(take[0] || take[1]) || (take[0] && !take[1] && leave_late[0])
          || (take[1] && take[0] && leave_late[1]);
      read_sel[a][2] = take[1] && take[0] && leave_late[1];
      read_sel[a][1] = take[0] && leave_late[0] && !(take[1] && leave_late[1]);
      read_sel[a][0] = !take[0] || !leave_late[0];
      write_sel[a][2] = take[1] && take[0];
      write_sel[a][1] = take[1] != take[0];
      write_sel[a][0] = !(take[0] || take[1]);

      // Ready follows the releases taken and not those that stay. A release can leave only
      // while at most one entry is stored, and then the count stays far below the limit
      // either way.
      count_offer[a] = '0;
      ready_offer[a] = 1'b0;
      read_ptr_offer[a] = '0;
      write_ptr_offer[a] = '0;
      for (int k = 0; k < 3; k++) begin
        count_offer[a] = count_offer[a] | (count_sel[a][k] ? count_plus[k] : '0);
        ready_offer[a] = ready_offer[a] | (write_sel[a][k] && ready_plus[k]);
        read_ptr_offer[a] = read_ptr_offer[a] | (read_sel[a][k] ? read_ptr_plus[k] : '0);
        write_ptr_offer[a] = write_ptr_offer[a] |
            (write_sel[a][k] ? ptr_t'(write_ptr_q + ptr_t'(k)) : '0);
      end
    end
  end

  // Beat packing
  always_comb begin
    head_avail = !store_empty || accept[0];
    out_load   = head_avail && out_free;

    if (store_empty) begin
      out_lo_d   = rel_record[0];
      out_hi_d   = rel_record[1];
      out_pair_d = rel_multi || accept[1];
    end else begin
      out_lo_d   = store_lo;
      out_hi_d   = (store_multi || store_two) ? store_hi : rel_record[0];
      out_pair_d = ctrl_multi || store_two || accept[0];
    end

    // Ingress releases are always a single record. An empty store has the cursor at zero,
    // so a beat that finds it empty and takes no release leaves the cursor as it is.
    cursor_d = cursor_q;
    if (BUILD == BUILD_INGRESS) begin
      cursor_d = out_load ? '0 : cursor_q;
    end else if (out_free) begin
      if (store_empty) begin
        if (rel_multi) begin
          cursor_d = (accept[0] && !rel_two) ? copy_t'(2) : '0;
        end else begin
          cursor_d = (accept[0] && accept[1] && !rel_single[1]) ? copy_t'(1) : '0;
        end
      end else if (ctrl_multi) begin
        cursor_d = ctrl_head_two ? '0 : copy_t'(cursor_q + 2'd2);
      end else if (store_two) begin
        cursor_d = ctrl_next_single ? '0 : copy_t'(1);
      end else begin
        cursor_d = (accept[0] && !rel_single[0]) ? copy_t'(1) : '0;
      end
    end
  end

  // Store and output control
  always_comb begin
    out_valid_d = out_valid_q ? (!m_enq_tready_i || head_avail) : head_avail;

    count_d     = '0;
    rel_ready_d = 1'b0;
    read_ptr_d  = '0;
    write_ptr_d = '0;
    for (int a = 0; a < OFFERS; a++) begin
      count_d     = count_d | (offer_pick_i[a] ? count_offer[a] : '0);
      rel_ready_d = rel_ready_d | (offer_pick_i[a] && ready_offer[a]);
      read_ptr_d  = read_ptr_d | (offer_pick_i[a] ? read_ptr_offer[a] : '0);
      write_ptr_d = write_ptr_d | (offer_pick_i[a] ? write_ptr_offer[a] : '0);
    end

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
      read_ptr_q      <= '0;
      read_ptr_ctrl_q <= '0;
      write_ptr_q     <= '0;
      count_q         <= '0;
      cursor_q        <= '0;
      rel_ready_q     <= 1'b0;
      out_valid_q     <= 1'b0;
      out_pair_q      <= 1'b0;
      out_take_q      <= 1'b0;
    end else begin
      read_ptr_q      <= read_ptr_d;
      read_ptr_ctrl_q <= read_ptr_d;
      write_ptr_q     <= write_ptr_d;
      count_q         <= count_d;
      cursor_q        <= cursor_d;
      rel_ready_q     <= rel_ready_d;
      out_valid_q     <= out_valid_d;
      out_take_q      <= out_free;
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
    hi_copy_q    <= store_empty && rel_multi;
    hi_queue_q   <= rel_i[0].queues[1];
    hi_last_q    <= rel_two;
    out_lo_old_q <= out_lo;
    out_hi_old_q <= out_hi;
  end

  assign out_lo = out_take_q ? out_lo_new_q : out_lo_old_q;
  // A release of several copies from an empty store puts its second copy in the upper
  // record. Its copy count is late, so instead of choosing 64 bits with it we load the
  // fields that differ beside the lower record and build the upper one from the registers.
  always_comb begin
    out_hi_new = out_hi_new_q;
    if (hi_copy_q) begin
      out_hi_new       = out_lo_new_q;
      out_hi_new.queue = hi_queue_q;
      out_hi_new.copy  = copy_t'(1);
      out_hi_new.last  = hi_last_q;
    end
  end

  assign out_hi         = out_take_q ? out_hi_new : out_hi_old_q;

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

  // Records that leave the queue, counted the plain way from the port
  logic [1:0] leave_plain;
  logic [1:0] pop_count;
  always_comb begin
    leave_plain = accept &
        leave_of(rel_total[0], store_empty, out_free, ctrl_multi, store_two, rel_single[1]);
    pop_count = pop_early + 2'(leave_plain[0]) + 2'(leave_plain[1] && rel_valid_i[0]);
  end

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

  // The next state is put together from an early part and the late selects. Check it
  // against the plain queue update, with the records a beat takes counted as in the beat.
  logic [1:0] beat_head_done;
  logic [1:0] beat_next_done;
  logic [1:0] beat_pop;
  always_comb begin
    if (store_empty) begin
      beat_head_done = 2'(!rel_multi || rel_two);
      beat_next_done = 2'(!rel_multi && accept[1] && rel_single[1]);
    end else begin
      beat_head_done = 2'(!store_multi || store_head_two);
      beat_next_done = 2'(!store_multi
          && (store_two ? store_next_single : (accept[0] && rel_single[0])));
    end
    beat_pop = out_load ? (beat_head_done + beat_next_done) : 2'd0;
  end

  `ADC_NEVER(a_pop_split, pop_count != beat_pop)
  `ADC_NEVER(a_count_update,
             count_d != count_t'(count_q + count_t'(push_count) - count_t'(beat_pop)))
  `ADC_NEVER(a_read_ptr_update, read_ptr_d != ptr_t'(read_ptr_q + ptr_t'(beat_pop)))
  `ADC_NEVER(a_write_ptr_update, write_ptr_d != ptr_t'(write_ptr_q + ptr_t'(push_count)))
  `ADC_NEVER(a_ready_update, rel_ready_d != (count_d <= READY_LIMIT))
  `ADC_NEVER(a_offer_pick_onehot, !$onehot(offer_pick_i))
  for (genvar a = 0; a < int'(OFFERS); a++) begin : g_offer_check
    `ADC_NEVER(a_selects_onehot, !$onehot(count_sel[a]) || !$onehot(read_sel[a]) || !$onehot(
               write_sel[a]))
  end
  // The picked offer is the release on the port
  logic [1:0] offer_valid_picked;
  release_t offer_picked;
  always_comb begin
    offer_valid_picked = '0;
    offer_picked = '0;
    for (int a = 0; a < OFFERS; a++) begin
      if (offer_pick_i[a]) begin
        offer_valid_picked = offer_valid_i[a];
        offer_picked = offer_i[a];
      end
    end
  end
  `ADC_NEVER(a_offer_valid, offer_valid_picked != rel_valid_i)
  `ADC_NEVER(a_offer_release, rel_valid_i[0] && (offer_picked != rel_i[0]))
  `ADC_NEVER(a_read_ptr_copy, read_ptr_ctrl_q != read_ptr_q)
  logic ctrl_mismatch;
  assign ctrl_mismatch = (ctrl_multi != store_multi) || (ctrl_head_two != store_head_two)
      || (store_two && (ctrl_next_single != store_next_single));
  `ADC_NEVER(a_ctrl_head, !store_empty && ctrl_mismatch)

  // The upper record built at the output is the second copy packed the plain way
  record_t hi_expect_q;
  always_ff @(posedge clk_i) hi_expect_q <= make_record(rel_i[0], copy_t'(1), rel_two);
  `ADC_NEVER(a_hi_copy, m_enq_tvalid_o && out_take_q && hi_copy_q && (out_hi_new != hi_expect_q))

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
