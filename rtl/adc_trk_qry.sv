// One-cycle query of the release engine. Every entry is compared with the candidate's
// effective domain and stamp, and two ORs over the entries tell whether an older packet with a
// pending re-tag to that domain exists, and whether an older packet is linked in it.
// The inputs must come from flops and the caller registers the outputs, so the compare
// and the OR own a full cycle. Threads in skip_i are left out of the pending term. A caller
// can split the table into groups, with a query and a copy of the key for each group.
module adc_trk_qry
  import adc_pkg::*;
  import adc_trk_pkg::*;
#(
    parameter int unsigned ENTRIES = NUM_THREADS
) (
    input  entry_t                table_i  [ENTRIES],
    input  domain_t               domain_i,
    input  stamp_t                stamp_i,
    input  logic    [ENTRIES-1:0] skip_i,
    output logic                  pending_o,
    output logic                  older_o
);

  localparam int unsigned LOW_W = STAMP_W - 1;

  // Same result as stamp_older. Synthesis builds the subtraction there as a ripple of the
  // borrow, so we take the borrow out of the lower bits from a tree of compares instead.
  function automatic logic stamp_before(stamp_t stamp, stamp_t than);
    logic [LOW_W-1:0] less;
    logic [LOW_W-1:0] same;
    less = ~stamp[LOW_W-1:0] & than[LOW_W-1:0];
    same = ~(stamp[LOW_W-1:0] ^ than[LOW_W-1:0]);
    for (int span = 1; span < int'(LOW_W); span = span * 2) begin
      for (int low = 0; low + span < int'(LOW_W); low = low + 2 * span) begin
        less[low] = less[low+span] || (same[low+span] && less[low]);
        same[low] = same[low+span] && same[low];
      end
    end
    return stamp[STAMP_W-1] ^ than[STAMP_W-1] ^ less[0];
  endfunction

  logic [ENTRIES-1:0] pending_hit;
  logic [ENTRIES-1:0] older_hit;

  always_comb begin
    for (int t = 0; t < int'(ENTRIES); t++) begin
      logic is_older;
      is_older = stamp_before(table_i[t].stamp, stamp_i);
      pending_hit[t] = is_older && entry_pending(table_i[t]) && !skip_i[t] &&
          (table_i[t].retag_domain == domain_i);
      older_hit[t] = is_older && table_i[t].linked && !entry_pending(table_i[t]) &&
          (table_i[t].domain == domain_i);
    end
  end

  assign pending_o = |pending_hit;
  assign older_o   = |older_hit;

endmodule
