// Table checks of the domain tail sources. Each source's tail thread is looked up in the
// thread table against the domain held in L1, so that the link stage only picks among the
// results. The linking domain is kept in several copies, each loaded by its own enable, so
// that neither the domain nor its late load enable drives a wide buffer tree.
module adc_trk_dom_look
  import adc_pkg::*;
  import adc_trk_pkg::*;
#(
    parameter int unsigned SOURCES = 7,
    parameter int unsigned DOMAIN_COPIES = 8
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        load_i            [DOMAIN_COPIES],
    input  domain_t     domain_i,
    output domain_t     domain_copy_o     [DOMAIN_COPIES],
    // Only some fields of the entries are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  entry_t      table_i           [  NUM_THREADS],
    /* verilator lint_on UNUSEDSIGNAL */
    input  tail_entry_t source_tail_i     [      SOURCES],
    input  logic        flight_domain_i,
    input  thread_t     flight_thread_i,
    output logic        source_in_domain_o[      SOURCES],
    output logic        source_tail_flag_o[      SOURCES],
    output logic        source_turn_o     [      SOURCES],
    output logic        source_flight_o   [      SOURCES],
    output logic        source_corrupt_o  [      SOURCES]
);

  // Domain copies, one for each group of table compares
  for (genvar c = 0; c < DOMAIN_COPIES; c++) begin : g_domain_copy
    (* dont_touch = "true" *) domain_t domain_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        domain_q <= '0;
      end else if (load_i[c]) begin
        domain_q <= domain_i;
      end
    end

    assign domain_copy_o[c] = domain_q;
  end

  // Checks of every thread against the linking domain, from flops
  thread_mask_t in_domain_mask;
  thread_mask_t tail_mask;
  thread_mask_t turn_mask;
  thread_mask_t corrupt_mask;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      in_domain_mask[t] = table_i[t].linked &&
          (table_i[t].domain == domain_copy_o[(t*DOMAIN_COPIES)/NUM_THREADS]);
      tail_mask[t] = table_i[t].tail;
      turn_mask[t] = table_i[t].turn && table_i[t].passed;
      corrupt_mask[t] = in_domain_mask[t] && !tail_mask[t];
    end
  end

  // Only the buffer, source 0, ranks above the link in L2, so every other source is chosen
  // only while the domains of L1 and L2 differ and needs no flight compare. The select
  // registers do not show this to synthesis, and the compare would sit on the RAM data.
  always_comb begin
    for (int k = 0; k < SOURCES; k++) begin
      source_flight_o[k] = (k == 0) && source_tail_i[k].valid && flight_domain_i &&
          (source_tail_i[k].tail == flight_thread_i);
      source_in_domain_o[k] = (source_tail_i[k].valid && in_domain_mask[source_tail_i[k].tail]) ||
          source_flight_o[k];
      source_tail_flag_o[k] = tail_mask[source_tail_i[k].tail] || source_flight_o[k];
      source_turn_o[k] = turn_mask[source_tail_i[k].tail] && !source_flight_o[k];
      source_corrupt_o[k] = source_tail_i[k].valid && corrupt_mask[source_tail_i[k].tail] &&
          !source_flight_o[k];
    end
  end

endmodule
