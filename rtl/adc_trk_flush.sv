// Flush of one domain after a parity or tail error. The domain is held, its head is found
// through the compare port, and its entries are offered to the release engine one after
// the other in list order. The table entry is then written as empty and the hold dropped.
module adc_trk_flush
  import adc_pkg::*;
  import adc_trk_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  flush_req_t link_req_i,
    input  flush_req_t record_req_i,
    output hold_t      hold_o,

    output logic    find_o,
    output domain_t find_domain_o,
    input  logic    find_ready_i,
    input  logic    found_valid_i,
    input  logic    found_i,
    input  thread_t found_thread_i,

    output thread_ref_t offer_o,
    input  thread_ref_t done_i,
    input  thread_ref_t next_i,

    output side_write_t side_o,
    input  logic        side_ready_i,

    output err_event_t event_o,
    input  logic       event_ack_i
);

  `include "adc_assert.svh"

  typedef enum logic [2:0] {
    IDLE,
    FIND,
    WAIT,
    RUN,
    CLEAR
  } state_e;

  state_e     state_q;
  domain_t    domain_q;
  thread_t    current_q;
  // Only some fields of this entry are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  flush_req_t cause_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       cause_pending_q;
  logic       end_pending_q;
  flush_req_t request;
  logic       free;
  logic       start;
  state_e     state_d;

  assign request        = record_req_i.valid ? record_req_i : link_req_i;
  assign free           = (state_q == IDLE) && !cause_pending_q && !end_pending_q;
  assign start          = free && request.valid;

  assign hold_o.valid   = state_q != IDLE;
  assign hold_o.domain  = domain_q;
  assign find_o         = state_q == FIND;
  assign find_domain_o  = domain_q;
  assign offer_o.valid  = state_q == RUN;
  assign offer_o.thread = current_q;

  always_comb begin
    side_o             = '0;
    side_o.valid       = (state_q == CLEAR) && side_ready_i;
    side_o.domain      = domain_q;
    side_o.entry.valid = 1'b0;
  end

  // Next state. The link request's valid comes from the domain RAM's tail check late in
  // the cycle, so the state is worked out with and without it and the request picks last.
  state_e state_kept;
  state_e state_if_link[2];

  always_comb begin
    state_kept = state_q;
    unique case (state_q)
      IDLE: state_kept = IDLE;
      FIND: if (find_ready_i) state_kept = WAIT;
      WAIT: if (found_valid_i) state_kept = found_i ? RUN : CLEAR;
      RUN: begin
        if (done_i.valid && (done_i.thread == current_q)) begin
          state_kept = next_i.valid ? RUN : CLEAR;
        end
      end
      CLEAR: if (side_ready_i) state_kept = IDLE;
      default: state_kept = IDLE;
    endcase
  end

  assign state_if_link[0] = (free && record_req_i.valid) ? FIND : state_kept;
  assign state_if_link[1] = free ? FIND : state_kept;
  assign state_d = link_req_i.valid ? state_if_link[1] : state_if_link[0];

  always_comb begin
    event_o        = '0;
    event_o.valid  = cause_pending_q || end_pending_q;
    event_o.kind   = cause_pending_q ? cause_q.kind : ERR_FLUSH;
    event_o.thread = cause_q.thread;
    event_o.aux    = 16'(cause_q.domain);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= IDLE;
      domain_q        <= '0;
      current_q       <= '0;
      cause_q         <= '0;
      cause_pending_q <= 1'b0;
      end_pending_q   <= 1'b0;
    end else begin
      if (event_ack_i) begin
        if (cause_pending_q) cause_pending_q <= 1'b0;
        else end_pending_q <= 1'b0;
      end
      state_q <= state_d;
      if (start) begin
        domain_q        <= request.domain;
        cause_q         <= request;
        cause_pending_q <= 1'b1;
      end
      unique case (state_q)
        WAIT: begin
          if (found_valid_i) current_q <= found_thread_i;
        end
        RUN: begin
          if (done_i.valid && (done_i.thread == current_q)) current_q <= next_i.thread;
        end
        CLEAR: begin
          if (side_ready_i) end_pending_q <= 1'b1;
        end
        default: ;
      endcase
    end
  end

  `ADC_ASSERT(StartFromIdle, start == ((state_q == IDLE) && (state_d == FIND)))
  `ADC_NEVER(AckWithoutEvent, event_ack_i && !event_o.valid)
  `ADC_COVER(CoverFlushEmpty, (state_q == WAIT) && found_valid_i && !found_i)

endmodule
