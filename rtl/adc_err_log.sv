// Error log FIFO
//
// Error events from all units are written into a 32-entry flop FIFO, at most two per cycle and
// lowest slot first. A pop in the same cycle frees its entry for the writes, and every event
// that does not get an entry sets the sticky overflow flag. The pop comes from a register, and
// the head, count and valid outputs already leave out the entry being popped, so a read in the
// cycle of the pop sees the log as it will be without that cycle's events.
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

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  // Storage and pointers
  err_log_t entry_q[DEPTH];
  err_log_t entry_d[DEPTH];
  logic [DEPTH-1:0] entry_write;
  ptr_t read_q, read_d;
  ptr_t write_q, write_d;
  count_t count_q, count_d;
  logic overflow_q, overflow_d;

  // Write selection
  logic     [SLOTS-1:0] slot_valid;
  logic     [SLOTS-1:0] first_pick;
  logic     [SLOTS-1:0] second_pick;
  logic     [DEPTH-1:0] at_first;
  logic     [DEPTH-1:0] at_second;
  logic                 first_found;
  logic                 second_found;
  logic                 third_found;
  count_t               events;
  logic                 room_one;
  logic                 room_two;
  logic                 write_first;
  logic                 write_second;
  count_t               writes;
  logic                 lost;
  logic                 pop;
  ptr_t                 head;
  logic                 view_valid;
  err_log_t             first_entry;
  err_log_t             second_entry;

  // First two valid slots, one-hot
  always_comb begin
    first_found  = 1'b0;
    second_found = 1'b0;
    third_found  = 1'b0;
    events       = '0;
    for (int s = 0; s < SLOTS; s++) begin
      slot_valid[s]  = event_i[s].valid;
      first_pick[s]  = slot_valid[s] && !first_found;
      second_pick[s] = slot_valid[s] && first_found && !second_found;
      third_found    = third_found || (slot_valid[s] && second_found);
      second_found   = second_found || (slot_valid[s] && first_found);
      first_found    = first_found || slot_valid[s];
      events         = events + count_t'(slot_valid[s]);
    end
  end

  // Entries of the picked slots
  always_comb begin
    err_log_t slot_entry;
    first_entry  = '0;
    second_entry = '0;
    for (int s = 0; s < SLOTS; s++) begin
      slot_entry = '{
          kind: event_i[s].kind,
          reserved: '0,
          thread: event_i[s].thread,
          aux: event_i[s].aux
      };
      if (first_pick[s]) begin
        first_entry = first_entry | slot_entry;
      end
      if (second_pick[s]) begin
        second_entry = second_entry | slot_entry;
      end
    end
  end

  // Room after this cycle's pop
  //
  // The room comes from the count and the registered pop, and is compared with the found
  // flags rather than with the event count, to keep the adder of the valid bits off the path
  // to the entries.
  always_comb begin
    pop          = log_pop_i && (count_q != '0);
    room_one     = (count_q != count_t'(DEPTH)) || pop;
    room_two     = (count_q < count_t'(DEPTH - 1)) || (pop && count_q == count_t'(DEPTH - 1));
    write_first  = first_found && room_one;
    write_second = second_found && room_two;
    writes       = count_t'(write_first) + count_t'(write_second);
    lost         = third_found || (second_found && !room_two) || (first_found && !room_one);
  end

  // Entry writes, the place of each entry known from the write pointer alone
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      at_first[i]    = write_q == ptr_t'(i);
      at_second[i]   = ptr_t'(write_q + ptr_t'(1)) == ptr_t'(i);
      entry_d[i]     = at_first[i] ? first_entry : second_entry;
      entry_write[i] = (at_first[i] && write_first) || (at_second[i] && write_second);
    end
  end

  // Pointers, count and overflow
  always_comb begin
    read_d     = read_q + ptr_t'(pop);
    write_d    = write_q + ptr_t'(writes);
    count_d    = count_q + writes - count_t'(pop);
    overflow_d = (overflow_q && !log_overflow_clear_i) || lost;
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
    for (int i = 0; i < DEPTH; i++) begin
      if (entry_write[i]) begin
        entry_q[i] <= entry_d[i];
      end
    end
  end

  // Head entry after this cycle's pop, zero when empty
  assign head           = read_q + ptr_t'(pop);
  assign view_valid     = count_q > count_t'(pop);
  assign log_valid_o    = view_valid;
  assign log_entry_o    = view_valid ? entry_q[head] : '0;
  assign log_count_o    = count_q - count_t'(pop);
  assign log_overflow_o = overflow_q;

  // Assertions
  `ADC_ASSERT(log_count_range, count_q <= count_t'(DEPTH))
  `ADC_ASSERT(log_pointers, ptr_t'(write_q - read_q) == ptr_t'(count_q))
  `ADC_ASSERT(log_writes_fit, writes <= count_t'(WRITES) && writes <= events)
  `ADC_ASSERT(log_writes_room, count_q + writes - count_t'(pop) <= count_t'(DEPTH))
  `ADC_ASSERT(log_lost_exact, lost == (events != writes))
  `ADC_ASSERT(log_second_after_first, write_second |-> write_first)
  `ADC_ASSERT(log_picks, $onehot0(first_pick) && $onehot0(second_pick)
              && (first_pick != '0) == first_found && (second_pick != '0) == second_found)
  `ADC_ASSERT(log_fill_order, second_found |-> first_pick < second_pick)
  `ADC_ASSERT(log_lost_sets_overflow, lost |=> log_overflow_o)
  `ADC_ASSERT(log_overflow_sticky, (log_overflow_o && !log_overflow_clear_i) |=> log_overflow_o)
  `ADC_ASSERT(log_view_count, 1'b1 |=> count_q == $past(log_count_o + writes))
  `ADC_ASSERT(log_view_head, (pop && view_valid) |=> (pop || log_entry_o == $past(log_entry_o)))
  `ADC_KNOWN(log_head_known, log_valid_o, log_entry_o)
  `ADC_KNOWN(log_pop_known, 1'b1, {log_pop_i, log_overflow_clear_i})

  for (genvar s = 0; s < SLOTS; s++) begin : gen_event_known
    `ADC_KNOWN(log_event_known, 1'b1, event_i[s].valid)
    `ADC_KNOWN(log_event_payload_known, event_i[s].valid, event_i[s])
  end

  `ADC_COVER(log_cover_two_writes, writes == count_t'(WRITES))
  `ADC_COVER(log_cover_full, count_q == count_t'(DEPTH))
  `ADC_COVER(log_cover_push_pop_full, count_q == count_t'(DEPTH) && pop && writes != '0)
  `ADC_COVER(log_cover_overflow, lost)

endmodule
