// Reset synchronizer, asynchronous assert and two-flop synchronous release
module adc_rst_sync (
    input  logic clk_i,
    // The assertion macros also sample the reset, in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic rst_no
);

  `include "adc_assert.svh"

  localparam int unsigned STAGES = 2;

  // The synchronized reset also feeds the assertions' disable iff downstream.
  /* verilator lint_off SYNCASYNCNET */
  logic [STAGES-1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[STAGES-1];

  // Release only after the input has been high for every stage
  `ADC_ASSERT(ReleaseAfterStages, $rose(rst_no) |-> $past(rst_ni, STAGES))

endmodule
