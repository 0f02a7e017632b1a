// One-read one-write RAM with a parity bit per entry and one cycle of read latency.
// Simulation always uses the flat array mem. Synthesis maps arrays over 4,096 bits onto
// fakeregfile_128x64 macros (small entries packed per word with the write mask, wide ones
// split over macros side by side, deep ones stacked in rows) and keeps smaller arrays in flops.
module adc_ram_1r1w #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,
    output logic              rparity_err_o
);

`ifndef SYNTHESIS
  // The wrapper has no reset, so its assertions are armed from the third clock edge on, by when
  // the reset of the logic that drives it has acted. A disable condition is read without
  // sampling, so one edge of margin is not enough. This exists in simulation only.
  logic [1:0] armed;
  logic       rst_ni;

  initial armed = 2'b00;

  always @(posedge clk_i) begin
    armed <= {armed[0], 1'b1};
  end

  assign rst_ni = armed[1];
`endif

  `include "adc_assert.svh"

  localparam int unsigned ENTRY_W = WIDTH + 1;

  // Entries are stored as {parity, data} with odd parity, so an all-zero word reads as an error.
  logic [ENTRY_W-1:0] wentry;
  logic [ENTRY_W-1:0] rentry;

  assign wentry        = {~^wdata_i, wdata_i};
  assign rdata_o       = rentry[WIDTH-1:0];
  assign rparity_err_o = ~^rentry;

`ifndef SYNTHESIS
  logic [ENTRY_W-1:0] mem[DEPTH];
  logic [ENTRY_W-1:0] rentry_q;

  // A plain always block, because testbenches flip bits of mem to inject parity errors and
  // always_ff would forbid that second writer.
  always @(posedge clk_i) begin
    if (we_i) begin
      mem[waddr_i] <= wentry;
    end
    if (re_i) begin
      rentry_q <= mem[raddr_i];
    end
  end

  assign rentry = rentry_q;
`else
  localparam int unsigned ARRAY_BITS = DEPTH * ENTRY_W;
  localparam int unsigned FLOP_MAX_BITS = 4096;

  if (ARRAY_BITS > FLOP_MAX_BITS) begin : g_macro
    localparam int unsigned MACRO_WORDS = 128;
    localparam int unsigned MACRO_ADDR_W = 7;
    localparam int unsigned MACRO_W = 64;

    // Entries per macro word, a power of two so that the slot is a plain address slice
    localparam int unsigned PACK = (ENTRY_W * 8 <= MACRO_W) ? 8 :
                                   (ENTRY_W * 4 <= MACRO_W) ? 4 :
                                   (ENTRY_W * 2 <= MACRO_W) ? 2 : 1;
    localparam int unsigned SLOT_SHIFT = $clog2(PACK);
    localparam int unsigned SLOT_W = (PACK > 1) ? SLOT_SHIFT : 1;
    localparam int unsigned COLS = (ENTRY_W + MACRO_W - 1) / MACRO_W;
    localparam int unsigned LINE_W = COLS * MACRO_W;
    localparam int unsigned WORDS = (DEPTH + PACK - 1) / PACK;
    localparam int unsigned ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [      ADDR_W-1:0] wword;
    logic [      ADDR_W-1:0] rword;
    logic [      SLOT_W-1:0] wslot;
    logic [      SLOT_W-1:0] rslot;
    logic [      SLOT_W-1:0] rslot_q;
    logic [       ROW_W-1:0] wrow;
    logic [       ROW_W-1:0] rrow;
    logic [       ROW_W-1:0] rrow_q;
    logic [MACRO_ADDR_W-1:0] wmacro_addr;
    logic [MACRO_ADDR_W-1:0] rmacro_addr;
    logic [      LINE_W-1:0] wline;
    logic [      LINE_W-1:0] wmask;
    logic [      LINE_W-1:0] rline       [ROWS];
    logic [      LINE_W-1:0] rline_sel;

    // Address split
    assign wword       = waddr_i >> SLOT_SHIFT;
    assign rword       = raddr_i >> SLOT_SHIFT;
    assign wslot       = SLOT_W'(waddr_i & ADDR_W'(PACK - 1));
    assign rslot       = SLOT_W'(raddr_i & ADDR_W'(PACK - 1));
    assign wrow        = ROW_W'(32'(wword) >> MACRO_ADDR_W);
    assign rrow        = ROW_W'(32'(rword) >> MACRO_ADDR_W);
    assign wmacro_addr = MACRO_ADDR_W'(wword);
    assign rmacro_addr = MACRO_ADDR_W'(rword);

    // Write line, the entry copied to every slot and the mask picking one
    always_comb begin
      wline = '0;
      wmask = '0;
      for (int slot = 0; slot < int'(PACK); slot++) begin
        wline[slot*ENTRY_W+:ENTRY_W] = wentry;
        if (32'(wslot) == slot) begin
          wmask[slot*ENTRY_W+:ENTRY_W] = '1;
        end
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (re_i && (32'(rrow) == row)),
            .raddr_in (rmacro_addr),
            .rdata_out(rline[row][col*MACRO_W+:MACRO_W]),
            .wclk     (clk_i),
            .wen_in   (we_i && (32'(wrow) == row)),
            .waddr_in (wmacro_addr),
            .wdata_in (wline[col*MACRO_W+:MACRO_W]),
            .wmask_in (wmask[col*MACRO_W+:MACRO_W])
        );
      end
    end

    // Row and slot of the last read, held with the macro output
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rrow_q  <= rrow;
        rslot_q <= rslot;
      end
    end

    always_comb begin
      rline_sel = rline[0];
      for (int row = 1; row < int'(ROWS); row++) begin
        if (32'(rrow_q) == row) begin
          rline_sel = rline[row];
        end
      end
      rentry = rline_sel[ENTRY_W-1:0];
      for (int slot = 1; slot < int'(PACK); slot++) begin
        if (32'(rslot_q) == slot) begin
          rentry = rline_sel[slot*ENTRY_W+:ENTRY_W];
        end
      end
    end
  end else begin : g_flop
    logic [ENTRY_W-1:0] mem[DEPTH];
    logic [ENTRY_W-1:0] rentry_q;

    // Plain always block for the same reason as in simulation
    always @(posedge clk_i) begin
      if (we_i) begin
        mem[waddr_i] <= wentry;
      end
      if (re_i) begin
        rentry_q <= mem[raddr_i];
      end
    end

    assign rentry = rentry_q;
  end
`endif

  `ADC_ASSERT(EnablesKnown, !$isunknown({we_i, re_i}))
  `ADC_ASSERT(WriteAddressKnown, we_i |-> !$isunknown(waddr_i))
  `ADC_ASSERT(ReadAddressKnown, re_i |-> !$isunknown(raddr_i))
  `ADC_NEVER(WriteOutOfRange, we_i && (32'(waddr_i) >= DEPTH))
  `ADC_NEVER(ReadOutOfRange, re_i && (32'(raddr_i) >= DEPTH))

endmodule
