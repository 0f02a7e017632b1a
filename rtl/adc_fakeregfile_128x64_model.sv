// Simulation model of the ASAP7 fakeregfile_128x64 macro (1R1W, bit write mask)

// The model takes the macro's own name so that the RAM wrapper binds to it in simulation.
/* verilator lint_off DECLFILENAME */
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);
  /* verilator lint_on DECLFILENAME */

  localparam int unsigned WORDS = 128;

  logic [63:0] mem[WORDS];

  // Masked write, in a plain always block so that a testbench may also flip stored bits
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Registered read, output held between reads, old data on a same-word write
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

`ifndef SYNTHESIS
  always @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      $error("%m: unknown write enable or address");
    end
  end

  always @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      $error("%m: unknown read enable or address");
    end
  end
`endif

endmodule
