// Flop FIFO of any depth, first entry visible at the output
module adc_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    // The assertion macros also sample the reset, in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input  logic               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic               push_i,
    input  logic [  WIDTH-1:0] data_i,
    output logic               full_o,
    input  logic               pop_i,
    output logic [  WIDTH-1:0] data_o,
    output logic               empty_o,
    output logic [COUNT_W-1:0] count_o
);

  `include "adc_assert.svh"

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == LAST) ? '0 : ptr + 1'b1;
  endfunction

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [PTR_W-1:0] wr_ptr_d;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_d;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] count_d;
  logic [COUNT_W-1:0] count_q;

  // Pointers and fill level
  always_comb begin
    wr_ptr_d = wr_ptr_q;
    rd_ptr_d = rd_ptr_q;
    count_d  = count_q;
    if (push_i) begin
      wr_ptr_d = next_ptr(wr_ptr_q);
    end
    if (pop_i) begin
      rd_ptr_d = next_ptr(rd_ptr_q);
    end
    if (push_i && !pop_i) begin
      count_d = count_q + 1'b1;
    end else if (pop_i && !push_i) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[wr_ptr_q] <= data_i;
    end
  end

  assign data_o  = mem_q[rd_ptr_q];
  assign full_o  = (count_q == COUNT_W'(DEPTH));
  assign empty_o = (count_q == '0);
  assign count_o = count_q;

  `ADC_ASSERT(ControlKnown, !$isunknown({push_i, pop_i}))
  `ADC_NEVER(PushWhenFull, push_i && full_o)
  `ADC_NEVER(PopWhenEmpty, pop_i && empty_o)
  `ADC_NEVER(CountOverflow, count_q > COUNT_W'(DEPTH))
  `ADC_ASSERT(PointersAgree,
              (count_q == '0 || count_q == COUNT_W'(DEPTH)) == (wr_ptr_q == rd_ptr_q))
  `ADC_COVER(Filled, full_o)

endmodule
