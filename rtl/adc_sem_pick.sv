// Round-robin picker that gives the index of its pick
//
// It picks like adc_rr_arb, the first request at or after the position behind the last accepted
// pick, but finds the lowest request with a binary tree that carries the index up with it. The
// index thus comes out after log2(N) levels, with no one-hot vector and no encoder behind it. A
// word given with each request is carried up the same tree and leaves with the pick.
module adc_sem_pick #(
    parameter  int unsigned N       = 4,
    parameter  int unsigned DATA_W  = 1,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               clk_i,
    // The assertion macros also sample the reset, in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input  logic               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [      N-1:0] req_i,
    input  logic [ DATA_W-1:0] data_i       [N],
    // The pick of the previous cycle if it was taken. The caller keeps it out of the requests
    // of this cycle.
    input  logic               taken_i,
    input  logic [INDEX_W-1:0] taken_index_i,
    output logic               valid_o,
    output logic [INDEX_W-1:0] index_o,
    output logic [ DATA_W-1:0] data_o
);

  `include "adc_assert.svh"

  localparam int unsigned LEVELS = INDEX_W;
  localparam int unsigned WIDTH = 1 << LEVELS;

  // Lowest set bit and its index, by pairs from the leaves up
  function automatic logic [INDEX_W:0] lowest(logic [N-1:0] vec);
    logic [  WIDTH-1:0] found;
    logic [INDEX_W-1:0] index [WIDTH];
    found = WIDTH'(vec);
    for (int i = 0; i < int'(WIDTH); i++) begin
      index[i] = '0;
    end
    for (int level = 0; level < int'(LEVELS); level++) begin
      for (int i = 0; i < int'(WIDTH >> (level + 1)); i++) begin
        logic left;
        logic right;
        left  = found[2*i];
        right = found[2*i+1];
        if (left) begin
          index[i] = index[2*i];
        end else begin
          index[i] = index[2*i+1];
          index[i][level] = 1'b1;
        end
        found[i] = left || right;
      end
    end
    return {found[0], index[0]};
  endfunction

  // Word of the lowest set bit, by the same pairs
  function automatic logic [DATA_W-1:0] lowest_data(logic [N-1:0] vec, logic [DATA_W-1:0] words[N]);
    logic [ WIDTH-1:0] found;
    logic [DATA_W-1:0] word  [WIDTH];
    found = WIDTH'(vec);
    for (int i = 0; i < int'(WIDTH); i++) begin
      word[i] = (i < int'(N)) ? words[i] : '0;
    end
    for (int level = 0; level < int'(LEVELS); level++) begin
      for (int i = 0; i < int'(WIDTH >> (level + 1)); i++) begin
        word[i]  = found[2*i] ? word[2*i] : word[2*i+1];
        found[i] = found[2*i] || found[2*i+1];
      end
    end
    return word[0];
  endfunction

  // The pointer moves in the cycle after the pick, from the caller's registers of the pick it
  // took, so that the late accept decision reaches one flop rather than every position.
  logic [     N-1:0] above_q;
  logic [     N-1:0] above;
  logic [ INDEX_W:0] masked_pick;
  logic [ INDEX_W:0] plain_pick;
  logic [DATA_W-1:0] masked_data;
  logic [DATA_W-1:0] plain_data;

  always_comb begin
    above = above_q;
    if (taken_i) begin
      for (int i = 0; i < int'(N); i++) begin
        above[i] = INDEX_W'(i) > taken_index_i;
      end
    end
  end

  assign masked_pick = lowest(req_i & above);
  assign plain_pick  = lowest(req_i);
  assign masked_data = lowest_data(req_i & above, data_i);
  assign plain_data  = lowest_data(req_i, data_i);
  assign valid_o     = plain_pick[INDEX_W];
  assign index_o     = masked_pick[INDEX_W] ? masked_pick[INDEX_W-1:0] : plain_pick[INDEX_W-1:0];
  assign data_o      = masked_pick[INDEX_W] ? masked_data : plain_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '1;
    end else begin
      above_q <= above;
    end
  end

  `ADC_NEVER(PickWithoutRequest, valid_o && !req_i[index_o])
  `ADC_NEVER(PickData, valid_o && (data_o != data_i[index_o]))
  `ADC_ASSERT(PickWhenRequest, (|req_i) == valid_o)
  `ADC_ASSERT(TakenKnown, !$isunknown(taken_i))

endmodule
