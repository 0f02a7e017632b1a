// Order tracker. Every packet in flight is an entry of the thread table, linked into the
// list of its domain in dispatch order, and its outcome waits in the record RAM of its
// completion port. The release engine hands the finished heads to the enqueue arbiter at
// one per cycle, re-tagged packets move between lists, and expiry, flush and quarantine
// recover from threads that hang or fail.
module adc_trk
  import adc_pkg::*;
  import adc_trk_pkg::*;
#(
    parameter  build_e      BUILD  = BUILD_INGRESS,
    localparam int unsigned OFFERS = int'(SRC_DIRECT1) + 1
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    // Link requests from the dispatcher
    input  logic                   link_valid_i,
    output logic                   link_ready_o,
    input  link_req_t              link_i,
    output logic                   linked_valid_o,
    output thread_t                linked_thread_o,
    output logic      [EPOCHS-1:0] epoch_live_o,

    // Completions
    input  logic        cmp0_valid_i,
    output logic        cmp0_ready_o,
    input  completion_t cmp0_data_i,
    input  logic        cmp1_valid_i,
    output logic        cmp1_ready_o,
    input  completion_t cmp1_data_i,

    // Watchdog expiry
    input logic    expire_valid_i,
    input thread_t expire_thread_i,
    input stamp_t  expire_stamp_i,

    // Releases to the enqueue arbiter
    output logic         [1:0] rel_valid_o,
    input  logic               rel_ready_i,
    output release_t           rel_o      [2],
    output thread_mask_t       free_set_o,

    // Offers of the commit to the enqueue arbiter
    output logic     [       1:0] offer_valid_o[OFFERS],
    output release_t              offer_o      [OFFERS],
    output logic     [OFFERS-1:0] offer_pick_o,

    // Thread state for the semaphore unit
    output thread_mask_t thr_running_o,
    output thread_mask_t thr_turn_o,
    output thread_mask_t thr_passed_o,
    output stamp_t       thr_stamp_o  [NUM_THREADS],
    input  logic         pass_valid_i,
    input  thread_t      pass_thread_i,
    output thread_end_t  thread_end_o [  END_SLOTS],

    // Quarantine release by software
    input logic    qrel_valid_i,
    input thread_t qrel_thread_i,

    // Errors and status
    output err_event_t                err_o           [4],
    output logic         [THREAD_W:0] inflight_count_o,
    output logic         [THREAD_W:0] quar_count_o,
    output thread_mask_t              quar_mask_o,
    output logic                      retag_count_o
);

  `include "adc_assert.svh"

  localparam int unsigned REC_W = record_width(BUILD);
  localparam int unsigned GROUPS = (NUM_THREADS < 16) ? NUM_THREADS : 16;
  localparam int unsigned GROUP_SIZE = NUM_THREADS / GROUPS;
  localparam int unsigned GROUP_W = $clog2(GROUP_SIZE + 1);

  entry_t                            table_q          [NUM_THREADS];
  logic                              init_done;

  // Link pipeline
  link_event_t                       link_event;
  link_flight_t                      link_flight;
  logic                              context_we;
  thread_t                           context_waddr;
  context_t                          context_wdata;
  flush_req_t                        link_flush_req;
  side_write_t                       side_write;
  logic                              side_ready;

  // Completion ports
  logic                              cmp_valid        [          2];
  logic                              cmp_ready        [          2];
  completion_t                       cmp_data         [          2];
  cmp_event_t                        cmp_event        [          2];
  thread_mask_t                      cmp_accept       [          2];
  thread_mask_t                      cmp_late         [          2];
  thread_ref_t                       cmp_match        [          2];
  logic          [ PORT_THREADS-1:0] cmp_onehot       [          2];
  outcome_t                          cmp_outcome      [          2];
  domain_t                           cmp_domain       [          2];
  domain_t                           cmp_query_domain [          2];
  stamp_t                            cmp_query_stamp  [          2];
  logic                              record_we        [          2];
  logic          [PORT_THREAD_W-1:0] record_waddr     [          2];
  logic          [        REC_W-1:0] record_wdata     [          2];
  thread_end_t                       cmp_end          [          2];
  err_event_t                        cmp_err          [          2];

  // Record and context reads
  logic                              record_re        [          2];
  logic          [PORT_THREAD_W-1:0] record_raddr     [          2];
  logic          [        REC_W-1:0] record_rdata     [          2];
  logic                              record_perr      [          2];
  logic                              context_re;
  thread_t                           context_raddr;
  logic          [    CONTEXT_W-1:0] context_rdata;
  logic                              context_perr;

  // Release engine
  unlink_t                           unlink           [          2];
  thread_mask_t                      unlink_mask;
  thread_mask_t                      retag_clear;
  thread_mask_t                      head_mask;
  thread_ref_t                       revoke;
  thread_ref_t                       revoke_apply;
  thread_mask_t                      retire_mask;
  thread_mask_t                      park;
  logic                              unpark;
  thread_end_t                       revoke_end;
  thread_end_t                       revoke_end_apply;
  err_event_t                        rel_err;
  flush_req_t                        record_flush_req;
  thread_ref_t                       flush_done;
  thread_ref_t                       flush_next;

  // Inserter, flush and turn engine
  hold_t                             hold_insert;
  hold_t                             hold_flush;
  logic                              insert_ready;
  logic                              insert_start;
  thread_t                           insert_thread;
  domain_t                           insert_domain;
  stamp_t                            insert_stamp;
  insert_event_t                     insert_event;
  hold_t                             insert_written;
  side_write_t                       insert_side;
  logic                              find;
  domain_t                           find_domain;
  logic                              find_ready;
  logic                              found_valid;
  logic                              found;
  thread_t                           found_thread;
  thread_ref_t                       flush_offer;
  side_write_t                       flush_side;
  err_event_t                        flush_event;
  logic                              flush_event_ack;
  thread_mask_t                      turn_taken;
  thread_ref_t                       turn_set;

  // Expiry stage
  logic                              expire_valid_q;
  thread_t                           expire_thread_q;
  thread_mask_t                      expire_hot_q;
  thread_ref_t                       expire_apply;
  thread_ref_t                       pass_event;
  thread_ref_t                       qrel_event;

  assign init_done_o = init_done;

  adc_trk_dom u_dom (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_o    (init_done),
      .link_valid_i   (link_valid_i),
      .link_ready_o   (link_ready_o),
      .link_i         (link_i),
      .linked_valid_o (linked_valid_o),
      .linked_thread_o(linked_thread_o),
      .table_i        (table_q),
      .unlink_i       (unlink),
      .hold_insert_i  (hold_insert),
      .hold_flush_i   (hold_flush),
      .side_i         (side_write),
      .side_ready_o   (side_ready),
      .link_o         (link_event),
      .flight_o       (link_flight),
      .context_we_o   (context_we),
      .context_waddr_o(context_waddr),
      .context_wdata_o(context_wdata),
      .flush_req_o    (link_flush_req)
  );

  assign cmp_valid[0] = cmp0_valid_i;
  assign cmp_valid[1] = cmp1_valid_i;
  assign cmp_data[0]  = cmp0_data_i;
  assign cmp_data[1]  = cmp1_data_i;
  assign cmp0_ready_o = cmp_ready[0];
  assign cmp1_ready_o = cmp_ready[1];

  for (genvar port = 0; port < 2; port++) begin : g_port
    adc_trk_cmp #(
        .BUILD(BUILD),
        .PORT (port)
    ) u_cmp (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .accept_i      (init_done),
        .valid_i       (cmp_valid[port]),
        .ready_o       (cmp_ready[port]),
        .data_i        (cmp_data[port]),
        .table_i       (table_q),
        .link_i        (link_event),
        .event_o       (cmp_event[port]),
        .accept_mask_o (cmp_accept[port]),
        .late_mask_o   (cmp_late[port]),
        .match_o       (cmp_match[port]),
        .onehot_o      (cmp_onehot[port]),
        .outcome_o     (cmp_outcome[port]),
        .domain_o      (cmp_domain[port]),
        .query_domain_o(cmp_query_domain[port]),
        .query_stamp_o (cmp_query_stamp[port]),
        .record_we_o   (record_we[port]),
        .record_waddr_o(record_waddr[port]),
        .record_wdata_o(record_wdata[port]),
        .thread_end_o  (cmp_end[port]),
        .err_o         (cmp_err[port])
    );
  end

  adc_ram_1r1w #(
      .DEPTH(PORT_THREADS),
      .WIDTH(REC_W)
  ) u_rec0_ram (
      .clk_i        (clk_i),
      .we_i         (record_we[0]),
      .waddr_i      (record_waddr[0]),
      .wdata_i      (record_wdata[0]),
      .re_i         (record_re[0]),
      .raddr_i      (record_raddr[0]),
      .rdata_o      (record_rdata[0]),
      .rparity_err_o(record_perr[0])
  );

  adc_ram_1r1w #(
      .DEPTH(PORT_THREADS),
      .WIDTH(REC_W)
  ) u_rec1_ram (
      .clk_i        (clk_i),
      .we_i         (record_we[1]),
      .waddr_i      (record_waddr[1]),
      .wdata_i      (record_wdata[1]),
      .re_i         (record_re[1]),
      .raddr_i      (record_raddr[1]),
      .rdata_o      (record_rdata[1]),
      .rparity_err_o(record_perr[1])
  );

  adc_ram_1r1w #(
      .DEPTH(NUM_THREADS),
      .WIDTH(CONTEXT_W)
  ) u_ctx_ram (
      .clk_i        (clk_i),
      .we_i         (context_we),
      .waddr_i      (context_waddr),
      .wdata_i      (context_wdata),
      .re_i         (context_re),
      .raddr_i      (context_raddr),
      .rdata_o      (context_rdata),
      .rparity_err_o(context_perr)
  );

  // Expiry meets the completions of the same cycle in C1, and the completion wins. The stamp
  // is compared on the way in, with the link in L2 as the newer stamp, and the state is read
  // through a one-hot copy of the thread, as in the completion intake.
  logic expire_stamp_match;
  logic expire_running;

  always_comb begin
    if (link_event.valid && (link_event.thread == expire_thread_i)) begin
      expire_stamp_match = link_event.stamp == expire_stamp_i;
    end else begin
      expire_stamp_match = table_q[expire_thread_i].stamp == expire_stamp_i;
    end
    expire_running = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      expire_running = expire_running || (expire_hot_q[t] && (table_q[t].state == THR_RUNNING));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expire_valid_q  <= 1'b0;
      expire_thread_q <= '0;
      expire_hot_q    <= '0;
    end else begin
      expire_valid_q  <= expire_valid_i && init_done && expire_stamp_match;
      expire_thread_q <= expire_thread_i;
      for (int t = 0; t < NUM_THREADS; t++) begin
        expire_hot_q[t] <= expire_valid_i && init_done && (expire_thread_i == thread_t'(t));
      end
    end
  end

  // Whenever the expiry applies, its thread is running, so a completion in C1 with the
  // thread's stamp is accepted there.
  assign expire_apply.valid = expire_valid_q && expire_running &&
                              !(cmp_match[0].valid && (cmp_match[0].thread == expire_thread_q)) &&
                              !(cmp_match[1].valid && (cmp_match[1].thread == expire_thread_q));
  assign expire_apply.thread = expire_thread_q;

  // A flush revoke meets the completions in C1 like an expiry, and the completion wins. The
  // thread is then done, and the flush drop hands it back to the pool. The revoke's thread end
  // leaves the commit a cycle later, so the lost revoke is kept for it.
  logic revoke_lost_q;

  assign revoke_apply.valid = revoke.valid &&
                              !(cmp_match[0].valid && (cmp_match[0].thread == revoke.thread)) &&
                              !(cmp_match[1].valid && (cmp_match[1].thread == revoke.thread));
  assign revoke_apply.thread = revoke.thread;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      revoke_lost_q <= 1'b0;
    end else begin
      revoke_lost_q <= revoke.valid && !revoke_apply.valid;
    end
  end

  always_comb begin
    revoke_end_apply       = revoke_end;
    revoke_end_apply.valid = revoke_end.valid && !revoke_lost_q;
  end

  assign pass_event.valid  = pass_valid_i;
  assign pass_event.thread = pass_thread_i;
  assign qrel_event.valid  = qrel_valid_i;
  assign qrel_event.thread = qrel_thread_i;

  adc_trk_rel #(
      .BUILD(BUILD)
  ) u_rel (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .table_i           (table_q),
      .cmp_i             (cmp_event),
      .cmp_onehot_i      (cmp_onehot),
      .cmp_outcome_i     (cmp_outcome),
      .cmp_domain_i      (cmp_domain),
      .cmp_query_domain_i(cmp_query_domain),
      .cmp_query_stamp_i (cmp_query_stamp),
      .expire_i          (expire_apply),
      .flush_offer_i     (flush_offer),
      .hold_flush_i      (hold_flush),
      .flush_done_o      (flush_done),
      .flush_next_o      (flush_next),
      .flush_req_o       (record_flush_req),
      .hold_insert_i     (hold_insert),
      .insert_ready_i    (insert_ready),
      .insert_written_i  (insert_written),
      .insert_start_o    (insert_start),
      .insert_thread_o   (insert_thread),
      .insert_domain_o   (insert_domain),
      .insert_stamp_o    (insert_stamp),
      .record_re_o       (record_re),
      .record_raddr_o    (record_raddr),
      .record_rdata_i    (record_rdata),
      .record_perr_i     (record_perr),
      .context_re_o      (context_re),
      .context_raddr_o   (context_raddr),
      .context_rdata_i   (context_t'(context_rdata)),
      .context_perr_i    (context_perr),
      .unlink_o          (unlink),
      .unlink_mask_o     (unlink_mask),
      .retag_clear_o     (retag_clear),
      .head_mask_o       (head_mask),
      .revoke_o          (revoke),
      .retire_mask_o     (retire_mask),
      .park_o            (park),
      .unpark_o          (unpark),
      .rel_valid_o       (rel_valid_o),
      .rel_ready_i       (rel_ready_i),
      .rel_o             (rel_o),
      .offer_valid_o     (offer_valid_o),
      .offer_o           (offer_o),
      .offer_pick_o      (offer_pick_o),
      .retag_count_o     (retag_count_o),
      .revoke_end_o      (revoke_end),
      .err_o             (rel_err)
  );

  adc_trk_rtg u_rtg (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .table_i       (table_q),
      .flight_i      (link_flight),
      .start_i       (insert_start),
      .start_thread_i(insert_thread),
      .start_domain_i(insert_domain),
      .start_stamp_i (insert_stamp),
      .ready_o       (insert_ready),
      .find_i        (find),
      .find_domain_i (find_domain),
      .find_ready_o  (find_ready),
      .found_valid_o (found_valid),
      .found_o       (found),
      .found_thread_o(found_thread),
      .hold_o        (hold_insert),
      .insert_o      (insert_event),
      .written_o     (insert_written),
      .side_o        (insert_side),
      .side_ready_i  (side_ready)
  );

  adc_trk_flush u_flush (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_req_i    (link_flush_req),
      .record_req_i  (record_flush_req),
      .hold_o        (hold_flush),
      .find_o        (find),
      .find_domain_o (find_domain),
      .find_ready_i  (find_ready),
      .found_valid_i (found_valid),
      .found_i       (found),
      .found_thread_i(found_thread),
      .offer_o       (flush_offer),
      .done_i        (flush_done),
      .next_i        (flush_next),
      .side_o        (flush_side),
      .side_ready_i  (side_ready && !insert_side.valid),
      .event_o       (flush_event),
      .event_ack_i   (flush_event_ack)
  );

  // One side write per cycle, the inserter first
  assign side_write = insert_side.valid ? insert_side : flush_side;

  adc_trk_turn u_turn (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .table_i(table_q),
      .taken_o(turn_taken),
      .set_o  (turn_set)
  );

  adc_trk_tab u_tab (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .link_i       (link_event),
      .cmp_i        (cmp_event),
      .cmp_accept_i (cmp_accept),
      .cmp_late_i   (cmp_late),
      .expire_i     (expire_apply),
      .pass_i       (pass_event),
      .qrel_i       (qrel_event),
      .unlink_i     (unlink_mask),
      .retag_clear_i(retag_clear),
      .head_i       (head_mask),
      .revoke_i     (revoke_apply),
      .retire_i     (retire_mask),
      .insert_i     (insert_event),
      .turn_set_i   (turn_set),
      .turn_taken_i (turn_taken),
      .park_i       (park),
      .unpark_i     (unpark),
      .table_o      (table_q),
      .free_set_o   (free_set_o)
  );

  // Thread ends and error events
  thread_end_t expire_end_q;
  err_event_t timeout_err;
  err_event_t slot_err_d[2];
  err_event_t slot_err_q[2];

  always_comb begin
    timeout_err        = '0;
    timeout_err.valid  = expire_apply.valid;
    timeout_err.kind   = ERR_TIMEOUT;
    timeout_err.thread = expire_thread_q;
    timeout_err.aux    = 16'(table_q[expire_thread_q].domain);
  end

  // Slots 2 and 3 take the first two of: timeout, context parity, flush event
  always_comb begin
    slot_err_d[0]   = '0;
    slot_err_d[1]   = '0;
    flush_event_ack = 1'b0;
    if (timeout_err.valid) begin
      slot_err_d[0]   = timeout_err;
      slot_err_d[1]   = rel_err.valid ? rel_err : flush_event;
      flush_event_ack = !rel_err.valid && flush_event.valid;
    end else if (rel_err.valid) begin
      slot_err_d[0]   = rel_err;
      slot_err_d[1]   = flush_event;
      flush_event_ack = flush_event.valid;
    end else begin
      slot_err_d[0]   = flush_event;
      flush_event_ack = flush_event.valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expire_end_q  <= '0;
      slot_err_q[0] <= '0;
      slot_err_q[1] <= '0;
    end else begin
      expire_end_q.valid  <= expire_apply.valid;
      expire_end_q.kind   <= END_EXPIRE;
      expire_end_q.thread <= expire_thread_q;
      slot_err_q[0]       <= slot_err_d[0];
      slot_err_q[1]       <= slot_err_d[1];
    end
  end

  assign thread_end_o[0] = cmp_end[0];
  assign thread_end_o[1] = cmp_end[1];
  assign thread_end_o[2] = expire_end_q;
  assign thread_end_o[3] = revoke_end_apply;
  assign err_o[0]        = cmp_err[0];
  assign err_o[1]        = cmp_err[1];
  assign err_o[2]        = slot_err_q[0];
  assign err_o[3]        = slot_err_q[1];

  // Per-thread outputs
  thread_mask_t quar_mask;
  thread_mask_t busy_mask;
  logic [EPOCHS-1:0] epoch_d;
  logic [EPOCHS-1:0] epoch_q;

  always_comb begin
    epoch_d = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      thr_running_o[t] = table_q[t].state == THR_RUNNING;
      thr_turn_o[t]    = (table_q[t].state == THR_RUNNING) && table_q[t].turn;
      thr_passed_o[t]  = table_q[t].passed;
      thr_stamp_o[t]   = table_q[t].stamp;
      quar_mask[t]     = table_q[t].state == THR_QUAR;
      busy_mask[t]     = (table_q[t].state == THR_RUNNING) || (table_q[t].state == THR_DONE);
      if (table_q[t].linked || entry_pending(table_q[t])) begin
        epoch_d[table_q[t].stamp[STAMP_W-1-:EPOCH_W]] = 1'b1;
      end
    end
  end

  // Counts in two stages: up to sixteen groups, then their sum
  logic [GROUP_W-1:0] busy_group_q [GROUPS];
  logic [GROUP_W-1:0] quar_group_q [GROUPS];
  logic [ THREAD_W:0] inflight_q;
  logic [ THREAD_W:0] quar_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q      <= '0;
      inflight_q   <= '0;
      quar_count_q <= '0;
      for (int g = 0; g < GROUPS; g++) begin
        busy_group_q[g] <= '0;
        quar_group_q[g] <= '0;
      end
    end else begin
      logic [THREAD_W:0] busy_sum;
      logic [THREAD_W:0] quar_sum;
      epoch_q <= epoch_d;
      for (int g = 0; g < GROUPS; g++) begin
        logic [GROUP_W-1:0] busy_count;
        logic [GROUP_W-1:0] quar_count;
        busy_count = '0;
        quar_count = '0;
        for (int i = 0; i < GROUP_SIZE; i++) begin
          busy_count = busy_count + GROUP_W'(busy_mask[g*GROUP_SIZE+i]);
          quar_count = quar_count + GROUP_W'(quar_mask[g*GROUP_SIZE+i]);
        end
        busy_group_q[g] <= busy_count;
        quar_group_q[g] <= quar_count;
      end
      busy_sum = '0;
      quar_sum = '0;
      for (int g = 0; g < GROUPS; g++) begin
        busy_sum = busy_sum + (THREAD_W + 1)'(busy_group_q[g]);
        quar_sum = quar_sum + (THREAD_W + 1)'(quar_group_q[g]);
      end
      inflight_q   <= busy_sum;
      quar_count_q <= quar_sum;
    end
  end

  assign epoch_live_o     = epoch_q;
  assign inflight_count_o = inflight_q;
  assign quar_count_o     = quar_count_q;
  assign quar_mask_o      = quar_mask;

  `ADC_KNOWN(ReleaseValidKnown, 1'b1, rel_valid_o)
  `ADC_NEVER(ReleaseBeforeInit, (rel_valid_o != 2'b00) && !init_done)
  `ADC_NEVER(LinkedBeforeInit, linked_valid_o && !init_done)
  `ADC_NEVER(CompletionReadyBeforeInit, (cmp0_ready_o || cmp1_ready_o) && !init_done)
  `ADC_ASSERT(FlushFindAfterLink,
              find_ready |=> !(link_flight.valid && (link_flight.domain == $past(find_domain))))

`ifndef SYNTHESIS
  // The expiry check as a read of the live table through the binary thread
  logic   expire_seen_q;
  stamp_t expire_stamp_q;
  logic   expire_by_table;

  always_ff @(posedge clk_i) begin
    expire_seen_q  <= expire_valid_i && init_done;
    expire_stamp_q <= expire_stamp_i;
  end

  always_comb begin
    expire_by_table = expire_seen_q && (table_q[expire_thread_q].state == THR_RUNNING) &&
        (table_q[expire_thread_q].stamp == expire_stamp_q);
    for (int port = 0; port < 2; port++) begin
      if (cmp_event[port].accept && (cmp_event[port].thread == expire_thread_q)) begin
        expire_by_table = 1'b0;
      end
    end
  end

  `ADC_ASSERT(ExpireAsTable, expire_apply.valid == expire_by_table)

  // A revoke is dropped only for a completion that C1 accepts
  logic revoke_accepted;

  always_comb begin
    revoke_accepted = 1'b0;
    for (int port = 0; port < 2; port++) begin
      if (cmp_event[port].accept && (cmp_event[port].thread == revoke.thread)) begin
        revoke_accepted = 1'b1;
      end
    end
  end

  `ADC_ASSERT(RevokeLostToAccept, revoke_apply.valid == (revoke.valid && !revoke_accepted))
`endif

endmodule
