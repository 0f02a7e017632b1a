// Completion intake of one port of the order tracker. C0 registers the completion with the
// domain of its thread, and C1 classifies it against the live thread table, resolves its
// outcome, writes the record RAM and offers it to the release engine. The table, the log
// and the thread end see the result one cycle later.
module adc_trk_cmp
  import adc_pkg::*;
  import adc_trk_pkg::*;
#(
    parameter  build_e      BUILD = BUILD_INGRESS,
    parameter  int unsigned PORT  = 0,
    localparam int unsigned REC_W = record_width(BUILD)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic accept_i,

    input  logic        valid_i,
    output logic        ready_o,
    input  completion_t data_i,

    input entry_t      table_i[NUM_THREADS],
    // Only the thread and stamp of the link are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input link_event_t link_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output cmp_event_t                      event_o,
    output thread_mask_t                    accept_mask_o,
    output thread_mask_t                    late_mask_o,
    output thread_ref_t                     match_o,
    output logic         [PORT_THREADS-1:0] onehot_o,
    output outcome_t                        outcome_o,
    output domain_t                         domain_o,
    output domain_t                         query_domain_o,
    output stamp_t                          query_stamp_o,

    output logic                     record_we_o,
    output logic [PORT_THREAD_W-1:0] record_waddr_o,
    output logic [        REC_W-1:0] record_wdata_o,

    output thread_end_t thread_end_o,
    output err_event_t  err_o
);

  `include "adc_assert.svh"

  localparam int unsigned BASE = PORT * PORT_THREADS;

  logic                           valid_q;
  completion_t                    data_q;
  domain_t                        domain_q;
  logic                           match_q;
  logic        [PORT_THREADS-1:0] hit_q;
  logic        [PORT_THREADS-1:0] hit_raw_q;
  logic        [PORT_THREADS-1:0] onehot_q;
  logic                           take_q;

  assign ready_o = accept_i;

  // Stamp compare, one cycle early
  // The link in L2 is the only writer of a stamp, and C1 sees its write, so the compare takes
  // the link's stamp when it writes this thread. Every thread compares its own stamp with the
  // port and ANDs its own decode, because a read of the table through the port's thread and
  // a single result fanned out to the port's threads do not fit behind the input delay. The
  // compares are kept, since synthesis otherwise folds them back into one compare behind a
  // read of the table, and the handshake is registered apart from the hit vector, so that it
  // fans out from a flop.
  logic                    on_port;
  logic                    take;
  logic                    link_equal;
  logic                    link_here;
  logic                    table_hit;
  logic [PORT_THREADS-1:0] port_decode;
  logic [PORT_THREADS-1:0] link_decode;
  (* keep *)
  logic [PORT_THREADS-1:0] table_equal;
  (* keep *)
  logic [PORT_THREADS-1:0] stamp_equal_d;
  logic [PORT_THREADS-1:0] hit_d;

  assign on_port    = int'(data_i.thread[THREAD_W-1]) == PORT;
  assign take       = valid_i && ready_o && on_port;
  assign link_equal = link_i.stamp == data_i.seq[STAMP_W-1:0];

  always_comb begin
    for (int j = 0; j < PORT_THREADS; j++) begin
      port_decode[j] = data_i.thread[PORT_THREAD_W-1:0] == PORT_THREAD_W'(j);
      link_decode[j] = link_i.valid && (link_i.thread == THREAD_W'(BASE + j));
      table_equal[j] = table_i[BASE+j].stamp == data_i.seq[STAMP_W-1:0];
      stamp_equal_d[j] = link_decode[j] ? link_equal : table_equal[j];
      hit_d[j] = port_decode[j] && stamp_equal_d[j];
    end
  end

  // Match without the link's compare in every lane
  // The port's decode is one-hot, so the OR of the hit vector is the link's compare when the
  // link writes the port's thread and the OR over the table's compares otherwise. The link's
  // result then joins at the last gate instead of fanning out ahead of the OR.
  assign link_here = link_i.valid && (int'(link_i.thread[THREAD_W-1]) == PORT) &&
      (link_i.thread[PORT_THREAD_W-1:0] == data_i.thread[PORT_THREAD_W-1:0]);
  assign table_hit = (port_decode & table_equal) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      data_q <= '0;
      domain_q <= '0;
      match_q <= 1'b0;
      take_q <= 1'b0;
      hit_raw_q <= '0;
      onehot_q <= PORT_THREADS'(1);
    end else begin
      valid_q <= valid_i && ready_o;
      match_q <= take && (link_here ? link_equal : table_hit);
      take_q <= take;
      hit_raw_q <= hit_d;
      if (valid_i && ready_o) begin
        data_q   <= data_i;
        domain_q <= table_i[data_i.thread].domain;
        onehot_q <= port_decode;
      end
    end
  end

  assign hit_q = hit_raw_q & {PORT_THREADS{take_q}};

  // Classification
  // The thread's state is read through the one-hot hit vector, so that each entry decides
  // its own update with one gate and no decoder of the thread sits behind data_q.
  logic wrong_port;
  logic accept;
  logic duplicate;
  logic late;
  logic unknown;
  logic malformed;

  always_comb begin
    accept_mask_o = '0;
    late_mask_o   = '0;
    duplicate     = 1'b0;
    for (int j = 0; j < PORT_THREADS; j++) begin
      accept_mask_o[BASE+j] = hit_q[j] && (table_i[BASE+j].state == THR_RUNNING);
      late_mask_o[BASE+j]   = hit_q[j] && (table_i[BASE+j].state == THR_QUAR);
      duplicate             = duplicate || (hit_q[j] && (table_i[BASE+j].state == THR_DONE));
    end
  end

  assign wrong_port = int'(data_q.thread[THREAD_W-1]) != PORT;
  assign accept     = accept_mask_o != '0;
  assign late       = late_mask_o != '0;
  assign unknown    = valid_q && !wrong_port && !(accept || duplicate || late);

  always_comb begin
    unique case (data_q.op)
      OP_ENQUEUE: malformed = 32'(data_q.queues[0]) >= build_queues(BUILD);
      OP_COPIES:
      malformed = (BUILD != BUILD_EGRESS) || (data_q.copies == '0) ||
                  (32'(data_q.copies) > MAX_COPIES);
      OP_DROP: malformed = 1'b0;
      default: malformed = 1'b1;
    endcase
  end

  // Outcome as released
  always_comb begin
    outcome_o        = '0;
    outcome_o.handle = data_q.handle;
    outcome_o.length = data_q.length;
    outcome_o.copies = NCOPIES_W'(1);
    if (malformed) begin
      outcome_o.status = REC_DROP_MALFORMED;
    end else if (data_q.op == OP_DROP) begin
      outcome_o.status = REC_DROP;
    end else if (data_q.op == OP_COPIES) begin
      outcome_o.status = REC_ENQUEUE;
      outcome_o.copies = data_q.copies;
      outcome_o.queues = data_q.queues;
    end else begin
      outcome_o.status    = REC_ENQUEUE;
      outcome_o.queues[0] = data_q.queues[0];
    end
  end

  always_comb begin
    event_o              = '0;
    event_o.accept       = accept;
    event_o.late         = late;
    event_o.thread       = data_q.thread;
    event_o.retag        = data_q.retag && !malformed;
    event_o.retag_domain = data_q.retag_domain;
  end

  assign match_o.valid  = match_q;
  assign match_o.thread = data_q.thread;
  assign onehot_o       = onehot_q;

  assign domain_o       = domain_q;
  assign query_domain_o = (data_q.retag && !malformed) ? data_q.retag_domain : domain_q;
  assign query_stamp_o  = data_q.seq[STAMP_W-1:0];

  assign record_we_o    = accept;
  assign record_waddr_o = data_q.thread[PORT_THREAD_W-1:0];
  assign record_wdata_o = REC_W'(outcome_pack(BUILD, outcome_o));

  // Thread end and error event, registered
  thread_end_t thread_end_q;
  err_event_t  err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thread_end_q <= '0;
      err_q        <= '0;
    end else begin
      thread_end_q.valid <= accept;
      thread_end_q.kind <= END_COMPLETE;
      thread_end_q.thread <= data_q.thread;
      err_q.valid <= wrong_port ? valid_q : (duplicate || late || unknown || (accept && malformed));
      err_q.thread <= data_q.thread;
      err_q.aux <= 16'(domain_q);
      if (wrong_port) begin
        err_q.kind <= ERR_WRONG_PORT;
      end else if (duplicate) begin
        err_q.kind <= ERR_DUPLICATE;
      end else if (late) begin
        err_q.kind <= ERR_LATE;
      end else if (unknown) begin
        err_q.kind <= ERR_UNKNOWN;
      end else begin
        err_q.kind <= ERR_MALFORMED;
      end
    end
  end

  assign thread_end_o = thread_end_q;
  assign err_o        = err_q;

  `ADC_KNOWN(CompletionKnown, valid_i && ready_o, data_i)
  `ADC_HANDSHAKE(CompletionHold, valid_i, ready_o, data_i)
  `ADC_ASSERT(HitOneHot, $onehot0(hit_q))
  `ADC_ASSERT(MatchHit, match_q == (hit_q != '0))
  `ADC_ASSERT(OneHotCopy, onehot_q == (PORT_THREADS'(1) << data_q.thread[PORT_THREAD_W-1:0]))

`ifndef SYNTHESIS
  // The classification as a read of the live table through the binary thread
  // Only some fields of this entry are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   stamp_equal;

  assign entry       = table_i[data_q.thread];
  assign stamp_equal = entry.stamp == data_q.seq[STAMP_W-1:0];

  `ADC_ASSERT(HitThread,
              (hit_q != '0) |-> (valid_q && !wrong_port && hit_q[data_q.thread[PORT_THREAD_W-1:0]]))
  `ADC_ASSERT(AcceptAsTable,
              accept == (valid_q && !wrong_port && stamp_equal && (entry.state == THR_RUNNING)))
  `ADC_ASSERT(DuplicateAsTable,
              duplicate == (valid_q && !wrong_port && stamp_equal && (entry.state == THR_DONE)))
  `ADC_ASSERT(LateAsTable,
              late == (valid_q && !wrong_port && stamp_equal && (entry.state == THR_QUAR)))
`endif

endmodule
