// One-cycle query of the release engine. Every entry is compared with the candidate's
// effective domain and stamp, and two 256-input ORs tell whether an older packet with a
// pending re-tag to that domain exists, and whether an older packet is linked in it.
// The inputs must come from flops and the caller registers the outputs, so the compare
// and the OR own a full cycle. Threads in skip_i are left out of the pending term.
module adc_trk_qry
  import adc_pkg::*;
  import adc_trk_pkg::*;
(
    input  entry_t       table_i  [NUM_THREADS],
    input  domain_t      domain_i,
    input  stamp_t       stamp_i,
    input  thread_mask_t skip_i,
    output logic         pending_o,
    output logic         older_o
);

  thread_mask_t pending_hit;
  thread_mask_t older_hit;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic is_older;
      is_older = stamp_older(table_i[t].stamp, stamp_i);
      pending_hit[t] = is_older && entry_pending(table_i[t]) && !skip_i[t] &&
          (table_i[t].retag_domain == domain_i);
      older_hit[t] = is_older && table_i[t].linked && !entry_pending(table_i[t]) &&
          (table_i[t].domain == domain_i);
    end
  end

  assign pending_o = |pending_hit;
  assign older_o   = |older_hit;

endmodule
