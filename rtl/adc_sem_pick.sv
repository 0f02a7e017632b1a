// Round-robin picker that gives the index of its pick
//
// It picks like adc_rr_arb, the first request at or after the position behind the last taken
// pick, but finds the lowest request with a binary tree that carries the index, and a word given
// with each request, up with it. Beside the tree a prefix OR gives the pick as a mask of the
// positions at and above it, which is registered, so that in the next cycle a taken pick is kept
// out and the position moves with no compare or decode of the index. With SPLIT_TAKEN set, the
// picks for a taken and a kept previous pick are built side by side and the taken flag only
// chooses between them at the output. With PREFIX_PICK set as well, each pick is found by a
// prefix OR and read through its one-hot position instead of the trees.
module adc_sem_pick #(
    parameter  int unsigned N           = 4,
    parameter  int unsigned DATA_W      = 1,
    parameter  bit          SPLIT_TAKEN = 1'b0,
    parameter  bit          PREFIX_PICK = 1'b0,
    localparam int unsigned INDEX_W     = (N > 1) ? $clog2(N) : 1
) (
    input  logic               clk_i,
    // The assertion macros also sample the reset, in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input  logic               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [      N-1:0] req_i,
    input  logic [ DATA_W-1:0] data_i       [N],
    // The pick of the previous cycle was taken. The picker keeps it out of this cycle's requests
    // itself. The caller's register of its index is only checked against the mask.
    input  logic               taken_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [INDEX_W-1:0] taken_index_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic               valid_o,
    output logic [INDEX_W-1:0] index_o,
    output logic [ DATA_W-1:0] data_o,
    // One-hot copy of the previous cycle's pick, zero if there was none
    output logic [      N-1:0] last_hot_o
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

  // Positions at and above the lowest set bit, by a prefix OR in log2 levels. In level L every
  // position with bit L set takes in the last position of the block below it.
  function automatic logic [N-1:0] from_lowest(logic [N-1:0] vec);
    logic [WIDTH-1:0] acc;
    acc = WIDTH'(vec);
    for (int level = 0; level < int'(LEVELS); level++) begin
      for (int i = 0; i < int'(WIDTH); i++) begin
        if (((i >> level) & 1) != 0) begin
          acc[i] = acc[i] || acc[((i>>level)<<level)-1];
        end
      end
    end
    return acc[N-1:0];
  endfunction

  // Mask of the previous pick, and the position, which moves in the cycle after a taken pick so
  // that the late accept decision reaches one flop rather than every position
  logic [N-1:0] from_q;
  logic [N-1:0] from_d;
  logic [N-1:0] taken_above;
  logic [N-1:0] taken_hot;
  logic [N-1:0] above_q;
  logic [N-1:0] above;

  assign taken_above = from_q << 1;
  assign taken_hot   = from_q & ~taken_above;
  assign above       = taken_i ? taken_above : above_q;
  assign last_hot_o  = taken_hot;

  if (SPLIT_TAKEN && PREFIX_PICK) begin : g_prefix
    // Each case searches a doubled vector, the requests above the position in the low half and
    // all requests in the high half, so its first set bit is the pick. Every stage of the prefix
    // OR is kept, because synthesis otherwise turned it into long OR chains. The taken flag
    // chooses the one-hot pick, and the index and word are read through it by AND-OR.
    localparam int unsigned STAGES = $clog2(2 * N);

    logic [N-1:0] case_hot  [2];
    logic [N-1:0] case_from [2];
    logic         case_valid[2];

    for (genvar taken = 0; taken < 2; taken++) begin : g_case
      logic [N-1:0] search_all;
      logic [N-1:0] search_above;
      logic [2*N-1:0] search;
      (* keep *) logic [STAGES:0][2*N-1:0] prefix;
      logic [2*N-1:0] first;
      logic above_any;

      if (taken == 0) begin : g_kept
        assign search_all   = req_i;
        assign search_above = req_i & above_q;
      end else begin : g_taken
        assign search_all   = req_i & ~taken_hot;
        assign search_above = req_i & taken_above;
      end

      assign search    = {search_all, search_above};
      assign prefix[0] = search;
      for (genvar stage = 0; stage < int'(STAGES); stage++) begin : g_stage
        assign prefix[stage+1] = prefix[stage] | (prefix[stage] << (2 ** stage));
      end

      assign first = search & ~(prefix[STAGES] << 1);
      assign above_any = prefix[STAGES][N-1];
      assign case_hot[taken] = first[N-1:0] | first[2*N-1:N];
      assign case_valid[taken] = prefix[STAGES][2*N-1];
      assign case_from[taken] = above_any ? prefix[STAGES][N-1:0] : prefix[STAGES][2*N-1:N];
    end

    // Without a request the index is all ones and, at a power-of-two size, the word is the last
    // one, as in the tree form, so the registers behind an idle pick take the same values.
    logic [N-1:0] pick_hot;
    logic [N-1:0] read_hot;

    assign pick_hot = taken_i ? case_hot[1] : case_hot[0];
    assign valid_o  = taken_i ? case_valid[1] : case_valid[0];
    assign from_d   = taken_i ? case_from[1] : case_from[0];

    always_comb begin
      read_hot = pick_hot;
      if (N == WIDTH) begin
        read_hot[N-1] = pick_hot[N-1] || !valid_o;
      end
      index_o = valid_o ? '0 : '1;
      data_o  = '0;
      for (int i = 0; i < int'(N); i++) begin
        if (read_hot[i]) begin
          index_o |= INDEX_W'(i);
          data_o |= data_i[i];
        end
      end
    end
  end else if (SPLIT_TAKEN) begin : g_split
    // Picks for a kept and for a taken previous pick
    logic [      N-1:0] kept_masked_req;
    logic [      N-1:0] taken_masked_req;
    logic [      N-1:0] taken_plain_req;
    logic [  INDEX_W:0] kept_masked;
    logic [  INDEX_W:0] kept_plain;
    logic [ DATA_W-1:0] kept_masked_data;
    logic [ DATA_W-1:0] kept_plain_data;
    logic [  INDEX_W:0] taken_masked;
    logic [  INDEX_W:0] taken_plain;
    logic [ DATA_W-1:0] taken_masked_data;
    logic [ DATA_W-1:0] taken_plain_data;
    logic [      N-1:0] kept_masked_from;
    logic [      N-1:0] kept_plain_from;
    logic [      N-1:0] taken_masked_from;
    logic [      N-1:0] taken_plain_from;
    logic [INDEX_W-1:0] kept_index;
    logic [ DATA_W-1:0] kept_data;
    logic [      N-1:0] kept_from;
    logic [INDEX_W-1:0] taken_index;
    logic [ DATA_W-1:0] taken_data;
    logic [      N-1:0] taken_from;

    assign kept_masked_req = req_i & above_q;
    assign taken_masked_req = req_i & taken_above;
    assign taken_plain_req = req_i & ~taken_hot;

    assign kept_masked = lowest(kept_masked_req);
    assign kept_plain = lowest(req_i);
    assign kept_masked_data = lowest_data(kept_masked_req, data_i);
    assign kept_plain_data = lowest_data(req_i, data_i);
    assign taken_masked = lowest(taken_masked_req);
    assign taken_plain = lowest(taken_plain_req);
    assign taken_masked_data = lowest_data(taken_masked_req, data_i);
    assign taken_plain_data = lowest_data(taken_plain_req, data_i);
    assign kept_masked_from = from_lowest(kept_masked_req);
    assign kept_plain_from = from_lowest(req_i);
    assign taken_masked_from = from_lowest(taken_masked_req);
    assign taken_plain_from = from_lowest(taken_plain_req);

    assign kept_index = kept_masked[INDEX_W] ? kept_masked[INDEX_W-1:0] : kept_plain[INDEX_W-1:0];
    assign kept_data = kept_masked[INDEX_W] ? kept_masked_data : kept_plain_data;
    assign kept_from = kept_masked[INDEX_W] ? kept_masked_from : kept_plain_from;
    assign taken_index = taken_masked[INDEX_W] ? taken_masked[INDEX_W-1:0] : taken_plain[INDEX_W-1:0];
    assign taken_data = taken_masked[INDEX_W] ? taken_masked_data : taken_plain_data;
    assign taken_from = taken_masked[INDEX_W] ? taken_masked_from : taken_plain_from;

    assign valid_o = taken_i ? taken_plain[INDEX_W] : kept_plain[INDEX_W];
    assign index_o = taken_i ? taken_index : kept_index;
    assign data_o = taken_i ? taken_data : kept_data;
    assign from_d = taken_i ? taken_from : kept_from;
  end else begin : g_joined
    logic [     N-1:0] plain_req;
    logic [     N-1:0] masked_req;
    logic [ INDEX_W:0] masked_pick;
    logic [ INDEX_W:0] plain_pick;
    logic [DATA_W-1:0] masked_data;
    logic [DATA_W-1:0] plain_data;

    assign plain_req   = req_i & ~(taken_i ? taken_hot : '0);
    assign masked_req  = plain_req & above;
    assign masked_pick = lowest(masked_req);
    assign plain_pick  = lowest(plain_req);
    assign masked_data = lowest_data(masked_req, data_i);
    assign plain_data  = lowest_data(plain_req, data_i);
    assign valid_o     = plain_pick[INDEX_W];
    assign index_o     = masked_pick[INDEX_W] ? masked_pick[INDEX_W-1:0] : plain_pick[INDEX_W-1:0];
    assign data_o      = masked_pick[INDEX_W] ? masked_data : plain_data;
    assign from_d      = masked_pick[INDEX_W] ? from_lowest(masked_req) : from_lowest(plain_req);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '1;
      from_q  <= '0;
    end else begin
      above_q <= above;
      from_q  <= from_d;
    end
  end

`ifndef SYNTHESIS
  // The mask of a taken pick against the caller's register of its index
  logic [N-1:0] taken_index_from;

  always_comb begin
    for (int i = 0; i < int'(N); i++) begin
      taken_index_from[i] = INDEX_W'(i) >= taken_index_i;
    end
  end

  `ADC_ASSERT(TakenMask, taken_i |-> (from_q == taken_index_from))

  // The prefix pick against the trees it replaces
  if (SPLIT_TAKEN && PREFIX_PICK) begin : g_prefix_check
    logic [N-1:0] tree_req;
    logic [N-1:0] tree_above;
    logic [INDEX_W:0] tree_masked;
    logic [INDEX_W:0] tree_plain;
    logic [INDEX_W-1:0] tree_index;
    logic [DATA_W-1:0] tree_data;
    logic [N-1:0] tree_from;

    always_comb begin
      tree_req = req_i & ~(taken_i ? taken_hot : '0);
      tree_above = taken_i ? taken_above : above_q;
      tree_masked = lowest(tree_req & tree_above);
      tree_plain = lowest(tree_req);
      if (tree_masked[INDEX_W]) begin
        tree_index = tree_masked[INDEX_W-1:0];
        tree_data  = lowest_data(tree_req & tree_above, data_i);
        tree_from  = from_lowest(tree_req & tree_above);
      end else begin
        tree_index = tree_plain[INDEX_W-1:0];
        tree_data  = lowest_data(tree_req, data_i);
        tree_from  = from_lowest(tree_req);
      end
    end

    `ADC_ASSERT(PrefixPickSame,
                (valid_o == tree_plain[INDEX_W]) && (index_o == tree_index)
                                && (data_o == tree_data) && (from_d == tree_from))
  end
  `ADC_ASSERT(PickMask, valid_o |-> (from_d == (~((N'(1) << index_o) - N'(1)))))
  `ADC_ASSERT(NoPickNoMask, !valid_o |-> (from_d == '0))
`endif

  `ADC_NEVER(PickTaken, valid_o && taken_i && (index_o == taken_index_i))
  `ADC_ASSERT(PickWhenRequest, (|(req_i & ~(taken_i ? taken_hot : '0))) == valid_o)
  `ADC_NEVER(PickWithoutRequest, valid_o && !req_i[index_o])
  `ADC_NEVER(PickData, valid_o && (data_o != data_i[index_o]))
  `ADC_ASSERT(TakenKnown, !$isunknown(taken_i))

endmodule
