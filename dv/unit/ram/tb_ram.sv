// Unit testbench of the parity RAM wrapper, in both its simulation and macro forms
module tb_ram;

  localparam int unsigned CASES = 8;

  logic                    clk;
  logic        [CASES-1:0] done;
  int unsigned             passes  [CASES];
  int unsigned             failures[CASES];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Domain table bank, packed four per macro word in four rows
  tb_ram_case #(
      .DEPTH (2048),
      .WIDTH (9),
      .SEED  (11),
      .CYCLES(30000)
  ) u_domain (
      .clk_i(clk),
      .done_o(done[0]),
      .passes_o(passes[0]),
      .failures_o(failures[0])
  );

  // Record RAMs, split over two and three macros side by side
  tb_ram_case #(
      .DEPTH (128),
      .WIDTH (70),
      .SEED  (12),
      .CYCLES(8000)
  ) u_record_ingress (
      .clk_i(clk),
      .done_o(done[1]),
      .passes_o(passes[1]),
      .failures_o(failures[1])
  );
  tb_ram_case #(
      .DEPTH (128),
      .WIDTH (135),
      .SEED  (13),
      .CYCLES(8000)
  ) u_record_egress (
      .clk_i(clk),
      .done_o(done[2]),
      .passes_o(passes[2]),
      .failures_o(failures[2])
  );

  // Context RAM, two rows
  tb_ram_case #(
      .DEPTH (256),
      .WIDTH (46),
      .SEED  (14),
      .CYCLES(8000)
  ) u_context (
      .clk_i(clk),
      .done_o(done[3]),
      .passes_o(passes[3]),
      .failures_o(failures[3])
  );

  // Flop array below the macro threshold
  tb_ram_case #(
      .DEPTH (64),
      .WIDTH (26),
      .SEED  (15),
      .CYCLES(4000)
  ) u_flop (
      .clk_i(clk),
      .done_o(done[4]),
      .passes_o(passes[4]),
      .failures_o(failures[4])
  );

  // Depths that leave a partial last row or word
  tb_ram_case #(
      .DEPTH (300),
      .WIDTH (40),
      .SEED  (16),
      .CYCLES(8000)
  ) u_odd_rows (
      .clk_i(clk),
      .done_o(done[5]),
      .passes_o(passes[5]),
      .failures_o(failures[5])
  );
  tb_ram_case #(
      .DEPTH (1001),
      .WIDTH (5),
      .SEED  (17),
      .CYCLES(12000)
  ) u_odd_pack (
      .clk_i(clk),
      .done_o(done[6]),
      .passes_o(passes[6]),
      .failures_o(failures[6])
  );
  tb_ram_case #(
      .DEPTH (1),
      .WIDTH (3),
      .SEED  (18),
      .CYCLES(500)
  ) u_single (
      .clk_i(clk),
      .done_o(done[7]),
      .passes_o(passes[7]),
      .failures_o(failures[7])
  );

  initial begin
    int unsigned total_pass;
    int unsigned total_fail;
    wait (&done);
    total_pass = 0;
    total_fail = 0;
    for (int i = 0; i < int'(CASES); i++) begin
      total_pass += passes[i];
      total_fail += failures[i];
    end
`ifdef SYNTHESIS
    $display("tb_ram: macro mapping of the synthesis path");
`endif
    $display("tb_ram: %0d passed, %0d failed", total_pass, total_fail);
    if (total_fail != 0) begin
      $fatal(1, "tb_ram: failures");
    end
    $finish;
  end

  initial begin
    #10ms;
    $fatal(1, "tb_ram: timeout");
  end

endmodule

// One RAM configuration against a reference array, with random traffic and parity injection
// The case module sits beside its testbench, and its macro geometry is only used with -DSYNTHESIS.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off UNUSEDSIGNAL */
module tb_ram_case #(
    parameter int unsigned DEPTH  = 128,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned SEED   = 1,
    parameter int unsigned CYCLES = 1000
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned passes_o,
    output int unsigned failures_o
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned ENTRY_W = WIDTH + 1;

  // Placement of an entry in the macros, worked out independently of the wrapper
  localparam int unsigned PACK = (ENTRY_W * 8 <= 64) ? 8 : (ENTRY_W * 4 <= 64) ? 4 :
                                 (ENTRY_W * 2 <= 64) ? 2 : 1;
  localparam int unsigned COLS = (ENTRY_W + 63) / 64;
  localparam int unsigned ROWS = ((DEPTH + PACK - 1) / PACK + 127) / 128;
  localparam bit MACROS = (DEPTH * ENTRY_W) > 4096;

  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;
  logic              rparity_err;

  adc_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i        (clk_i),
      .we_i         (we),
      .waddr_i      (waddr),
      .wdata_i      (wdata),
      .re_i         (re),
      .raddr_i      (raddr),
      .rdata_o      (rdata),
      .rparity_err_o(rparity_err)
  );

  // Reference contents
  logic        [WIDTH-1:0] model             [DEPTH];
  bit                      written           [DEPTH];
  bit                      corrupt           [DEPTH];

  // Expected read result, held until the next read
  bit                      expect_valid;
  logic        [WIDTH-1:0] expect_data;
  bit                      expect_err;
  bit                      expect_data_known;

  int unsigned             rng;
  int unsigned             errors;
  int unsigned             checks;
  int unsigned             collisions;
  int unsigned             parity_hits;

  function automatic int unsigned next_rand();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic logic [WIDTH-1:0] rand_data();
    logic [WIDTH+31:0] value;
    value = '0;
    for (int i = 0; i < int'(WIDTH); i += 32) begin
      value = {value[WIDTH-1:0], next_rand()};
    end
    return value[WIDTH-1:0];
  endfunction

  function automatic logic [ADDR_W-1:0] rand_addr();
    return ADDR_W'(next_rand() % DEPTH);
  endfunction

  // Parity injection into the stored entry
  bit          inject;
  int unsigned inject_addr;
  int unsigned inject_bit;

`ifndef SYNTHESIS
  always @(posedge inject) begin
    u_ram.mem[inject_addr][inject_bit] = ~u_ram.mem[inject_addr][inject_bit];
  end
`else
  if (MACROS) begin : g_inject_macro
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        always @(posedge inject) begin
          int unsigned word;
          int unsigned bit_index;
          word      = inject_addr / PACK;
          bit_index = (inject_addr % PACK) * ENTRY_W + inject_bit;
          if (word / 128 == row && bit_index / 64 == col) begin
            u_ram.g_macro.g_row[row].g_col[col].u_macro.mem[word % 128][bit_index % 64] =
                ~u_ram.g_macro.g_row[row].g_col[col].u_macro.mem[word % 128][bit_index % 64];
          end
        end
      end
    end
  end else begin : g_inject_flop
    always @(posedge inject) begin
      u_ram.g_flop.mem[inject_addr][inject_bit] = ~u_ram.g_flop.mem[inject_addr][inject_bit];
    end
  end
`endif

  task automatic check_output(string what);
    if (!expect_valid) return;
    checks++;
    if (rparity_err !== expect_err || (expect_data_known && rdata !== expect_data)) begin
      errors++;
      if (errors < 10) begin
        $error("%m %s: rdata %h err %b, expected %h err %b", what, rdata, rparity_err, expect_data,
               expect_err);
      end
    end
  endtask

  // One cycle of stimulus, set up after the falling edge
  task automatic cycle(bit do_write, int unsigned write_addr, logic [WIDTH-1:0] write_data,
                       bit do_read, int unsigned read_addr);
    @(negedge clk_i);
    check_output("traffic");
    we    = do_write;
    waddr = ADDR_W'(write_addr);
    wdata = write_data;
    re    = do_read;
    raddr = ADDR_W'(read_addr);
    if (do_read) begin
      // A read sees the contents before this cycle's write
      expect_valid      = written[read_addr];
      expect_data       = model[read_addr];
      expect_err        = corrupt[read_addr];
      expect_data_known = 1'b1;
      if (do_write && write_addr == read_addr) begin
        collisions++;
      end
    end
    if (do_write) begin
      model[write_addr]   = write_data;
      written[write_addr] = 1'b1;
      corrupt[write_addr] = 1'b0;
    end
  endtask

  task automatic random_traffic(int unsigned count);
    int unsigned window;
    for (int unsigned n = 0; n < count; n++) begin
      int unsigned w_addr;
      int unsigned r_addr;
      bit          w_en;
      bit          r_en;
      // Narrow address windows now and then, so that reads meet writes
      window = (next_rand() % 4 == 0) ? 4 : DEPTH;
      w_addr = (window < DEPTH) ? (next_rand() % window) : (next_rand() % DEPTH);
      r_en   = (next_rand() % 4) != 0;
      w_en   = (next_rand() % 3) != 0;
      r_addr = (next_rand() % 4 == 0) ? w_addr : (next_rand() % DEPTH);
      if (!written[r_addr] && r_en) begin
        // Never-written entries have unknown contents, so write them first
        w_en   = 1'b1;
        w_addr = r_addr;
        r_en   = 1'b0;
      end
      cycle(w_en, w_addr, rand_data(), r_en, r_addr);
    end
    cycle(1'b0, 0, '0, 1'b0, 0);
  endtask

  task automatic parity_injection(int unsigned count);
    for (int unsigned n = 0; n < count; n++) begin
      int unsigned addr;
      int unsigned bit_index;
      addr      = next_rand() % DEPTH;
      bit_index = next_rand() % ENTRY_W;
      if (!written[addr]) begin
        cycle(1'b1, addr, rand_data(), 1'b0, 0);
      end
      @(negedge clk_i);
      check_output("before injection");
      we          = 1'b0;
      re          = 1'b0;
      inject_addr = addr;
      inject_bit  = bit_index;
      inject      = 1'b1;
      #0.1;
      inject = 1'b0;
      if (bit_index < WIDTH) begin
        model[addr][bit_index] = ~model[addr][bit_index];
      end
      corrupt[addr] = 1'b1;
      parity_hits++;

      // Read the bad entry, then rewrite and read it clean, once in the same cycle
      cycle(1'b0, 0, '0, 1'b1, addr);
      cycle(1'b0, 0, '0, 1'b0, 0);
      cycle(1'b1, addr, rand_data(), 1'b1, addr);
      cycle(1'b0, 0, '0, 1'b1, addr);
    end
    cycle(1'b0, 0, '0, 1'b0, 0);
  endtask

  int unsigned failed_before;

  initial begin
    done_o       = 1'b0;
    passes_o     = 0;
    failures_o   = 0;
    rng          = 32'h9E37_79B9 ^ (SEED * 32'h0101_0101);
    errors       = 0;
    checks       = 0;
    collisions   = 0;
    parity_hits  = 0;
    expect_valid = 1'b0;
    inject       = 1'b0;
    we           = 1'b0;
    re           = 1'b0;
    waddr        = '0;
    raddr        = '0;
    wdata        = '0;
    for (int i = 0; i < int'(DEPTH); i++) begin
      written[i] = 1'b0;
      corrupt[i] = 1'b0;
    end

    // Random reads and writes with read-during-write and held output
    failed_before = errors;
    random_traffic(CYCLES);
    if (errors == failed_before && collisions > 0 && checks > CYCLES / 2) passes_o++;
    else failures_o++;

    // Fill every entry, then read every entry back
    failed_before = errors;
    for (int unsigned addr = 0; addr < DEPTH; addr++) begin
      cycle(1'b1, addr, rand_data(), 1'b0, 0);
    end
    for (int unsigned addr = 0; addr < DEPTH; addr++) begin
      cycle(1'b0, 0, '0, 1'b1, addr);
    end
    cycle(1'b0, 0, '0, 1'b0, 0);
    if (errors == failed_before) passes_o++;
    else failures_o++;

    // Parity errors on single flipped bits
    failed_before = errors;
    parity_injection(DEPTH < 64 ? 2 * DEPTH : 64);
    if (errors == failed_before && parity_hits > 0) passes_o++;
    else failures_o++;

    if (errors != 0) begin
      $error("%m: %0d mismatches in %0d checks", errors, checks);
    end
    done_o = 1'b1;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on DECLFILENAME */
