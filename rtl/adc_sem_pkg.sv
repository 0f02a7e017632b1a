// Internal types of the semaphore unit
package adc_sem_pkg;
  import adc_pkg::*;

  // State of a thread's pending request
  typedef enum logic [2:0] {
    PEND_NONE   = 3'd0,
    PEND_WAIT   = 3'd1,
    PEND_READY  = 3'd2,
    PEND_QUEUED = 3'd3,
    PEND_OWED   = 3'd4
  } pend_e;

  // Error grant of a rejected request, and whether it waits for the answer to the pending
  // request of its thread
  typedef struct packed {
    logic     behind;
    sem_gnt_t grant;
  } reject_t;

  // Grant in the output buffer. A grant from a queue or an owed grant gets its sequence number
  // from the sequence RAM one cycle after it enters the buffer.
  typedef struct packed {
    logic     late_seq;
    sem_gnt_t grant;
  } out_grant_t;

  // Thread picked to join its queue, with the semaphore of its request
  typedef struct packed {
    logic    valid;
    thread_t thread;
    sem_t    sem;
  } join_slot_t;

  // Sequence number read for a grant, and whether it failed parity
  typedef struct packed {
    logic fail;
    seq_t seq;
  } seq_read_t;

  localparam int unsigned ERR_GRANTS = 4;
  localparam int unsigned ERR_COUNT_W = $clog2(ERR_GRANTS + 1);
  localparam int unsigned ERR_INDEX_W = $clog2(ERR_GRANTS);

  // Held error grants counted per thread. A thread sends fewer than 2^WDOG_W requests before the
  // watchdog expires it, so the count fills only while the watchdog is off.
  localparam int unsigned HELD_W = WDOG_W;
  localparam int unsigned HELD_MAX = (1 << HELD_W) - 1;

  // Whether one of this cycle's thread ends is for the thread
  function automatic logic ends_now(thread_t thread, thread_end_t ends[END_SLOTS]);
    logic hit;
    hit = 1'b0;
    for (int i = 0; i < END_SLOTS; i++) begin
      hit |= ends[i].valid && (ends[i].thread == thread);
    end
    return hit;
  endfunction

  function automatic err_event_t make_event(err_kind_e kind, thread_t thread, sem_t sem);
    err_event_t event_out;
    event_out.valid  = 1'b1;
    event_out.kind   = kind;
    event_out.thread = thread;
    event_out.aux    = 16'(sem);
    return event_out;
  endfunction

endpackage
