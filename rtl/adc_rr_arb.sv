// Round-robin arbiter with a one-hot grant and a pointer moved on accept
module adc_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk_i,
    // The assertion macros also sample the reset, in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input  logic         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [N-1:0] req_i,
    input  logic         accept_i,
    output logic [N-1:0] grant_o
);

  `include "adc_assert.svh"

  // Prefix OR in log2(N) levels, bit i set when any bit 0..i is set
  function automatic logic [N-1:0] prefix_or(logic [N-1:0] vec);
    logic [N-1:0] acc;
    acc = vec;
    for (int shift = 1; shift < int'(N); shift = shift * 2) begin
      acc = acc | (acc << shift);
    end
    return acc;
  endfunction

  function automatic logic [N-1:0] lowest_one(logic [N-1:0] vec);
    return vec & ~(prefix_or(vec) << 1);
  endfunction

  // Positions after the last accepted grant
  logic [N-1:0] above_d;
  logic [N-1:0] above_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  assign masked_req   = req_i & above_q;
  assign masked_grant = lowest_one(masked_req);
  assign plain_grant  = lowest_one(req_i);
  assign grant_o      = (|masked_req) ? masked_grant : plain_grant;

  // The prefix OR of the lowest request equals the prefix OR of all requests, so the pointer is
  // taken from the requests in parallel with the grant rather than behind it.
  always_comb begin
    above_d = above_q;
    if (accept_i && (|req_i)) begin
      above_d = ((|masked_req) ? prefix_or(masked_req) : prefix_or(req_i)) << 1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '1;
    end else begin
      above_q <= above_d;
    end
  end

  `ADC_ASSERT(GrantOneHot, $onehot0(grant_o))
  `ADC_NEVER(GrantWithoutRequest, (grant_o & ~req_i) != '0)
  `ADC_ASSERT(GrantWhenRequest, (|req_i) |-> (|grant_o))
  `ADC_ASSERT(AcceptKnown, !$isunknown(accept_i))

endmodule
