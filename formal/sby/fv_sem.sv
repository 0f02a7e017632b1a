// Formal harness of the semaphore unit
module fv_sem
  import adc_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         accept_i,
    input logic         sem_req_valid_i,
    input sem_req_t     sem_req_data_i,
    input logic         sem_rel_valid_i,
    input sem_rel_t     sem_rel_data_i,
    input logic         sem_gnt_ready_i,
    input thread_mask_t thr_running_i,
    input thread_mask_t thr_turn_i,
    input thread_mask_t thr_passed_i,
    input stamp_t       thr_stamp_i     [NUM_THREADS],
    input thread_end_t  thread_end_i    [  END_SLOTS]
);

  logic       sem_req_ready;
  logic       sem_rel_ready;
  logic       sem_gnt_valid;
  sem_gnt_t   sem_gnt_data;
  logic       pass_valid;
  thread_t    pass_thread;
  err_event_t sem_err             [2];
  logic       grant_count;
  logic       auto_release_count;

  adc_sem u_sem (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .accept_i            (accept_i),
      .sem_req_valid_i     (sem_req_valid_i),
      .sem_req_ready_o     (sem_req_ready),
      .sem_req_data_i      (sem_req_data_i),
      .sem_rel_valid_i     (sem_rel_valid_i),
      .sem_rel_ready_o     (sem_rel_ready),
      .sem_rel_data_i      (sem_rel_data_i),
      .sem_gnt_valid_o     (sem_gnt_valid),
      .sem_gnt_ready_i     (sem_gnt_ready_i),
      .sem_gnt_data_o      (sem_gnt_data),
      .thr_running_i       (thr_running_i),
      .thr_turn_i          (thr_turn_i),
      .thr_passed_i        (thr_passed_i),
      .thr_stamp_i         (thr_stamp_i),
      .pass_valid_o        (pass_valid),
      .pass_thread_o       (pass_thread),
      .thread_end_i        (thread_end_i),
      .err_o               (sem_err),
      .grant_count_o       (grant_count),
      .auto_release_count_o(auto_release_count)
  );

  // Reset in the first cycle only
  logic started_q;

  initial started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // Handshakes and thread ends
  logic         req_take;
  logic         rel_take;
  logic         gnt_take;
  logic         gnt_ok;
  thread_mask_t ending;

  assign req_take = sem_req_valid_i && sem_req_ready;
  assign rel_take = sem_rel_valid_i && sem_rel_ready;
  assign gnt_take = sem_gnt_valid && sem_gnt_ready_i;

  always_comb begin
    ending = '0;
    for (int i = 0; i < END_SLOTS; i++) begin
      if (thread_end_i[i].valid) begin
        ending[thread_end_i[i].thread] = 1'b1;
      end
    end
  end

  // Last request of each thread as the cores see it: whether it is still open (no grant with
  // its sequence number yet), whether its thread has ended since, and whether the thread was
  // seen with the turn from its handshake on
  logic         [NUM_THREADS-1:0] req_open_q;
  logic         [NUM_THREADS-1:0] req_live_q;
  logic         [NUM_THREADS-1:0] req_seen_q;
  logic         [NUM_THREADS-1:0] req_ordered_q;
  logic         [NUM_THREADS-1:0] turn_seen_q;
  seq_t                           req_seq_q     [NUM_THREADS];
  sem_t                           req_sem_q     [NUM_THREADS];
  thread_mask_t                   ended_q;
  logic                           accepted_q;

  // Holder of each semaphore as the cores see it: from its GNT_OK until its release or end
  logic         [   NUM_SEMS-1:0] held_q;
  logic         [   NUM_SEMS-1:0] granted_q;
  thread_t                        holder_q      [   NUM_SEMS];

  logic                           gnt_current;
  thread_t                        gnt_thread;
  sem_t                           gnt_sem;

  assign gnt_thread = sem_gnt_data.thread;
  assign gnt_sem = sem_gnt_data.sem;
  assign gnt_ok = gnt_take && (sem_gnt_data.status == GNT_OK);
  assign gnt_current = req_live_q[gnt_thread] && (sem_gnt_data.seq == req_seq_q[gnt_thread]) &&
      (sem_gnt_data.sem == req_sem_q[gnt_thread]);

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      req_open_q    <= '0;
      req_live_q    <= '0;
      req_seen_q    <= '0;
      req_ordered_q <= '0;
      turn_seen_q   <= '0;
      held_q        <= '0;
      granted_q     <= '0;
      ended_q       <= '0;
      accepted_q    <= 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        req_seq_q[t] <= '0;
        req_sem_q[t] <= '0;
      end
      for (int s = 0; s < NUM_SEMS; s++) begin
        holder_q[s] <= '0;
      end
    end else begin
      ended_q    <= ending;
      accepted_q <= accepted_q || accept_i;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (thr_turn_i[t]) begin
          turn_seen_q[t] <= 1'b1;
        end
        if (gnt_take && (gnt_thread == thread_t'(t)) && (sem_gnt_data.seq == req_seq_q[t])) begin
          req_open_q[t] <= 1'b0;
        end
        if (req_take && (sem_req_data_i.thread == thread_t'(t))) begin
          req_open_q[t]    <= 1'b1;
          req_live_q[t]    <= 1'b1;
          req_seen_q[t]    <= 1'b1;
          req_ordered_q[t] <= sem_req_data_i.mode == SEM_ORDERED;
          turn_seen_q[t]   <= thr_turn_i[t];
          req_seq_q[t]     <= sem_req_data_i.seq;
          req_sem_q[t]     <= sem_req_data_i.sem;
        end
        if (ending[t]) begin
          req_open_q[t] <= 1'b0;
          req_live_q[t] <= 1'b0;
        end
      end
      for (int s = 0; s < NUM_SEMS; s++) begin
        logic    held;
        thread_t holder;
        held   = held_q[s];
        holder = holder_q[s];
        if (gnt_ok && gnt_current && (gnt_sem == sem_t'(s))) begin
          held         = 1'b1;
          holder       = gnt_thread;
          granted_q[s] <= 1'b1;
        end
        if ((rel_take && (sem_rel_data_i.op == SEM_RELEASE) && (sem_rel_data_i.sem == sem_t'(s)) &&
             (sem_rel_data_i.thread == holder)) || ending[holder]) begin
          held = 1'b0;
        end
        held_q[s]   <= held;
        holder_q[s] <= holder;
      end
    end
  end

  // Environment. The tracker shows the turn only for running threads, keeps a running thread's
  // stamp, turn and passed flag, drops the running flag in the cycle after an end, and keeps
  // the reset done flag up once set. Thread ends come one per cycle, in slot 0, because the unit
  // handles the four slots alike and each slot more multiplies the search. A core waits for the
  // answer to a request before it sends the next one or releases that semaphore, and the
  // sequence numbers of a thread never go back and grow from one packet to the next.
  // Thread state of the previous cycle
  thread_mask_t running_q;
  thread_mask_t turn_q;
  thread_mask_t passed_q;
  stamp_t       stamp_q  [NUM_THREADS];

  always @(posedge clk_i) begin
    running_q <= thr_running_i;
    turn_q    <= thr_turn_i;
    passed_q  <= thr_passed_i;
    stamp_q   <= thr_stamp_i;
  end

  // Sequence numbers and stamps below 16, to keep the search short. The unit only compares them.
  localparam int unsigned SMALL_W = 4;

  always_comb begin
    if (rst_ni) begin
      assume (sem_req_data_i.seq[SEQ_W-1:SMALL_W] == '0);
      assume (sem_rel_data_i.seq[SEQ_W-1:SMALL_W] == '0);
      for (int t = 0; t < NUM_THREADS; t++) begin
        assume (thr_stamp_i[t][STAMP_W-1:SMALL_W] == '0);
      end
      assume ((thr_turn_i & ~thr_running_i) == '0);
      for (int i = 1; i < END_SLOTS; i++) begin
        assume (!thread_end_i[i].valid);
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (started_q && running_q[t] && thr_running_i[t]) begin
          assume (thr_stamp_i[t] == stamp_q[t]);
          assume (thr_turn_i[t] || !turn_q[t]);
          assume (thr_passed_i[t] || !passed_q[t]);
        end
      end
      assume ((thr_running_i & ended_q) == '0);
      if (accepted_q) begin
        assume (accept_i);
      end
      if (sem_req_valid_i) begin
        assume (!req_open_q[sem_req_data_i.thread]);
        if (req_seen_q[sem_req_data_i.thread]) begin
          assume (sem_req_data_i.seq >= req_seq_q[sem_req_data_i.thread]);
          if (!req_live_q[sem_req_data_i.thread]) begin
            assume (sem_req_data_i.seq != req_seq_q[sem_req_data_i.thread]);
          end
        end
      end
      if (sem_rel_valid_i && (sem_rel_data_i.op == SEM_RELEASE)) begin
        assume (!(req_open_q[sem_rel_data_i.thread] &&
                  (req_sem_q[sem_rel_data_i.thread] == sem_rel_data_i.sem)));
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_ni && started_q) begin
      if (gnt_ok && gnt_current) begin
        assert (!held_q[gnt_sem]);
        if (req_ordered_q[gnt_thread]) begin
          assert (turn_seen_q[gnt_thread]);
        end
      end
    end
  end

  // Threads that ended at least once, and whether the last request came after such an end
  thread_mask_t ended_once_q;
  thread_mask_t req_again_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      ended_once_q <= '0;
      req_again_q  <= '0;
    end else begin
      ended_once_q <= ended_once_q | ending;
      if (req_take) begin
        req_again_q[sem_req_data_i.thread] <= ended_once_q[sem_req_data_i.thread];
      end
    end
  end

  // A request waiting for a semaphore that another thread holds
  logic contended;

  always_comb begin
    contended = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (req_open_q[t] && held_q[req_sem_q[t]] && (holder_q[req_sem_q[t]] != thread_t'(t))) begin
        contended = 1'b1;
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni && started_q) begin
      cover (gnt_ok && gnt_current && req_ordered_q[gnt_thread]);
      cover (gnt_ok && gnt_current && granted_q[gnt_sem] && !held_q[gnt_sem]);
      cover (contended);
      cover (gnt_ok && gnt_current && req_again_q[gnt_thread]);
    end
  end

endmodule
