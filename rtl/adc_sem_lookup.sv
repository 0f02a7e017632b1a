// Thread state of the semaphore message ports
//
// The request and release ports each name a thread, whose running, turn and passed flags and
// stamp are read here for the check register. The message ports have weak drivers, so their
// thread is decoded first and the state is read through the one-hot select. A binary read put
// the port behind select nets of fan-out above a thousand.
module adc_sem_lookup
  import adc_pkg::*;
(
    // Thread and stamp of each port
    input thread_t req_thread_i,
    input stamp_t  req_stamp_i,
    input thread_t rel_thread_i,
    input stamp_t  rel_stamp_i,

    // Thread state from the tracker
    input thread_mask_t thr_running_i,
    input thread_mask_t thr_turn_i,
    input thread_mask_t thr_passed_i,
    input stamp_t       thr_stamp_i  [NUM_THREADS],

    // Request port
    output thread_mask_t req_hot_o,
    output logic         req_match_o,
    output logic         req_turn_o,
    output logic         req_passed_o,

    // Release port
    output thread_mask_t rel_hot_o,
    output logic         rel_match_o,
    output logic         rel_passed_o
);

  stamp_t req_stamp;
  logic   req_running;
  stamp_t rel_stamp;
  logic   rel_running;

  assign req_hot_o = NUM_THREADS'(1) << req_thread_i;
  assign rel_hot_o = NUM_THREADS'(1) << rel_thread_i;

  always_comb begin
    req_stamp    = '0;
    req_running  = 1'b0;
    req_turn_o   = 1'b0;
    req_passed_o = 1'b0;
    rel_stamp    = '0;
    rel_running  = 1'b0;
    rel_passed_o = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (req_hot_o[t]) begin
        req_stamp |= thr_stamp_i[t];
        req_running |= thr_running_i[t];
        req_turn_o |= thr_turn_i[t];
        req_passed_o |= thr_passed_i[t];
      end
      if (rel_hot_o[t]) begin
        rel_stamp |= thr_stamp_i[t];
        rel_running |= thr_running_i[t];
        rel_passed_o |= thr_passed_i[t];
      end
    end
  end

  assign req_match_o = req_running && (req_stamp == req_stamp_i);

  assign rel_match_o = rel_running && (rel_stamp == rel_stamp_i);

endmodule
