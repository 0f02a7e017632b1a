// Error log FIFO
//
// Error events from all units are written into a 32-entry flop FIFO, at most two per cycle and
// lowest slot first. A pop in the same cycle frees its entry for the writes, and every event
// that does not get an entry sets the sticky overflow flag.
module adc_err_log
  import adc_pkg::*;
#(
    parameter  int unsigned SLOTS   = 6,
    parameter  int unsigned DEPTH   = 32,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                     clk_i,
    // The assertion macros also sample the reset, in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  err_event_t               event_i             [SLOTS],
    output logic                     log_valid_o,
    output err_log_t                 log_entry_o,
    input  logic                     log_pop_i,
    output logic       [COUNT_W-1:0] log_count_o,
    output logic                     log_overflow_o,
    input  logic                     log_overflow_clear_i
);

  `include "adc_assert.svh"

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned WRITES = 2;
  localparam int unsigned SLOT_W = $clog2(SLOTS);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  // Storage and pointers
  err_log_t entry_q[DEPTH];
  err_log_t entry_d[DEPTH];
  ptr_t read_q, read_d;
  ptr_t write_q, write_d;
  count_t count_q, count_d;
  logic overflow_q, overflow_d;

  // Write selection
  logic     [ SLOTS-1:0] slot_valid;
  logic     [SLOT_W-1:0] first_slot;
  logic     [SLOT_W-1:0] second_slot;
  logic                  first_found;
  logic                  second_found;
  count_t                events;
  count_t                room;
  count_t                writes;
  logic                  pop;
  err_log_t              first_entry;
  err_log_t              second_entry;

  // First two valid slots
  always_comb begin
    first_slot   = '0;
    second_slot  = '0;
    first_found  = 1'b0;
    second_found = 1'b0;
    events       = '0;
    for (int s = 0; s < SLOTS; s++) begin
      slot_valid[s] = event_i[s].valid;
      if (slot_valid[s]) begin
        events = events + count_t'(1);
        if (!first_found) begin
          first_slot  = SLOT_W'(s);
          first_found = 1'b1;
        end else if (!second_found) begin
          second_slot  = SLOT_W'(s);
          second_found = 1'b1;
        end
      end
    end
    first_entry = '{
        kind: event_i[first_slot].kind,
        reserved: '0,
        thread: event_i[first_slot].thread,
        aux: event_i[first_slot].aux
    };
    second_entry = '{
        kind: event_i[second_slot].kind,
        reserved: '0,
        thread: event_i[second_slot].thread,
        aux: event_i[second_slot].aux
    };
  end

  // Room after this cycle's pop
  always_comb begin
    pop = log_pop_i && (count_q != '0);
    room = count_t'(DEPTH) - count_q + count_t'(pop);

    writes = events;
    if (writes > count_t'(WRITES)) begin
      writes = count_t'(WRITES);
    end
    if (writes > room) begin
      writes = room;
    end
  end

  // Pointers, count and overflow
  always_comb begin
    entry_d = entry_q;
    if (writes != '0) begin
      entry_d[write_q] = first_entry;
    end
    if (writes == count_t'(WRITES)) begin
      entry_d[write_q+ptr_t'(1)] = second_entry;
    end

    read_d     = read_q + ptr_t'(pop);
    write_d    = write_q + ptr_t'(writes);
    count_d    = count_q + writes - count_t'(pop);
    overflow_d = (overflow_q && !log_overflow_clear_i) || (events != writes);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q     <= '0;
      write_q    <= '0;
      count_q    <= '0;
      overflow_q <= 1'b0;
    end else begin
      read_q     <= read_d;
      write_q    <= write_d;
      count_q    <= count_d;
      overflow_q <= overflow_d;
    end
  end

  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
  end

  // Head entry, zero when empty
  assign log_valid_o    = (count_q != '0);
  assign log_entry_o    = log_valid_o ? entry_q[read_q] : '0;
  assign log_count_o    = count_q;
  assign log_overflow_o = overflow_q;

  // Assertions
  `ADC_ASSERT(log_count_range, count_q <= count_t'(DEPTH))
  `ADC_ASSERT(log_pointers, ptr_t'(write_q - read_q) == ptr_t'(count_q))
  `ADC_ASSERT(log_writes_fit, writes <= room && writes <= count_t'(WRITES) && writes <= events)
  `ADC_ASSERT(log_fill_order, (first_found && second_found) |-> first_slot < second_slot)
  `ADC_ASSERT(log_lost_sets_overflow, (events != writes) |=> log_overflow_o)
  `ADC_ASSERT(log_overflow_sticky, (log_overflow_o && !log_overflow_clear_i) |=> log_overflow_o)
  `ADC_KNOWN(log_head_known, log_valid_o, log_entry_o)
  `ADC_KNOWN(log_pop_known, 1'b1, {log_pop_i, log_overflow_clear_i})

  for (genvar s = 0; s < SLOTS; s++) begin : gen_event_known
    `ADC_KNOWN(log_event_known, 1'b1, event_i[s].valid)
    `ADC_KNOWN(log_event_payload_known, event_i[s].valid, event_i[s])
  end

  `ADC_COVER(log_cover_two_writes, writes == count_t'(WRITES))
  `ADC_COVER(log_cover_full, count_q == count_t'(DEPTH))
  `ADC_COVER(log_cover_push_pop_full, count_q == count_t'(DEPTH) && pop && writes != '0)
  `ADC_COVER(log_cover_overflow, events != writes)

endmodule
