// Error and recovery unit
//
// The unit times every dispatched thread and hands expired threads to the tracker one per
// cycle, logs the error events of the tracker and the semaphore unit into a FIFO that software
// reads, and counts the events of each kind for the registers.
module adc_err
  import adc_pkg::*;
#(
    localparam int unsigned TRK_SLOTS = 4,
    localparam int unsigned SEM_SLOTS = 2,
    localparam int unsigned SLOTS = TRK_SLOTS + SEM_SLOTS,
    localparam int unsigned EVENT_COUNT_W = $clog2(SLOTS + 1),
    localparam int unsigned LOG_DEPTH = 32,
    localparam int unsigned LOG_COUNT_W = $clog2(LOG_DEPTH + 1)
) (
    input  logic                            clk_i,
    // The assertion macros below also sample the reset, in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic        [       WDOG_W-1:0] wdog_limit_i,
    input  logic                            dispatch_fire_i,
    input  thread_t                         dispatch_thread_i,
    input  stamp_t                          dispatch_stamp_i,
    input  thread_end_t                     thread_end_i        [END_SLOTS],
    output logic                            expire_valid_o,
    output thread_t                         expire_thread_o,
    output stamp_t                          expire_stamp_o,
    input  err_event_t                      trk_err_i           [TRK_SLOTS],
    input  err_event_t                      sem_err_i           [SEM_SLOTS],
    output logic                            log_valid_o,
    output err_log_t                        log_entry_o,
    input  logic                            log_pop_i,
    output logic        [  LOG_COUNT_W-1:0] log_count_o,
    output logic                            log_overflow_o,
    input  logic                            log_overflow_clear_i,
    output logic        [EVENT_COUNT_W-1:0] err_count_o         [ERR_KINDS]
);

  `include "adc_assert.svh"

  // Event slots, tracker first
  err_event_t events[SLOTS];

  always_comb begin
    for (int s = 0; s < TRK_SLOTS; s++) begin
      events[s] = trk_err_i[s];
    end
    for (int s = 0; s < SEM_SLOTS; s++) begin
      events[TRK_SLOTS+s] = sem_err_i[s];
    end
  end

  // Events per kind this cycle
  always_comb begin
    for (int k = 0; k < ERR_KINDS; k++) begin
      err_count_o[k] = '0;
      for (int s = 0; s < SLOTS; s++) begin
        if (events[s].valid && events[s].kind == err_kind_e'(k)) begin
          err_count_o[k] = err_count_o[k] + EVENT_COUNT_W'(1);
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Every valid event is counted under exactly one kind
  logic [EVENT_COUNT_W-1:0] valid_events;
  logic [EVENT_COUNT_W-1:0] counted_events;

  always_comb begin
    valid_events   = '0;
    counted_events = '0;
    for (int s = 0; s < SLOTS; s++) begin
      valid_events = valid_events + EVENT_COUNT_W'(events[s].valid);
    end
    for (int k = 0; k < ERR_KINDS; k++) begin
      counted_events = counted_events + err_count_o[k];
    end
  end

  `ADC_ASSERT(err_count_total, counted_events == valid_events)
`endif

  adc_err_wdog u_wdog (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .wdog_limit_i     (wdog_limit_i),
      .dispatch_fire_i  (dispatch_fire_i),
      .dispatch_thread_i(dispatch_thread_i),
      .dispatch_stamp_i (dispatch_stamp_i),
      .thread_end_i     (thread_end_i),
      .expire_valid_o   (expire_valid_o),
      .expire_thread_o  (expire_thread_o),
      .expire_stamp_o   (expire_stamp_o)
  );

  adc_err_log #(
      .SLOTS(SLOTS),
      .DEPTH(LOG_DEPTH)
  ) u_log (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .event_i             (events),
      .log_valid_o         (log_valid_o),
      .log_entry_o         (log_entry_o),
      .log_pop_i           (log_pop_i),
      .log_count_o         (log_count_o),
      .log_overflow_o      (log_overflow_o),
      .log_overflow_clear_i(log_overflow_clear_i)
  );

endmodule
