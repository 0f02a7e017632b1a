// Write ports of the two domain RAM banks. The banks are cleared after reset, then the link
// in L2 writes its own tail and the side-write buffer writes through a register of its own.
// The link wins a bank over the buffer, and the buffer's write waits in its register.
module adc_trk_dom_write
  import adc_pkg::*;
  import adc_trk_pkg::*;
#(
    localparam int unsigned BANK_AW = $clog2(DOMAIN_BANK_DEPTH)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    output logic                      init_writing_o,
    output logic        [BANK_AW-1:0] init_count_o,
    output logic                      init_done_o,
    input  logic                      buf_valid_i,
    input  domain_t                   buf_domain_i,
    input  tail_entry_t               buf_entry_i,
    input  logic        [BANK_AW-1:0] l1_index_i,
    input  logic                      l2_valid_i,
    input  domain_t                   l2_domain_i,
    input  thread_t                   l2_thread_i,
    output logic                      other_we_o    [2],
    output logic        [BANK_AW-1:0] other_addr_o  [2],
    output logic                      other_we_q_o  [2],
    output logic        [BANK_AW-1:0] other_addr_q_o[2],
    output tail_entry_t               other_data_q_o[2],
    output logic                      l2_write_o    [2],
    output logic                      write_en_o    [2],
    output logic        [BANK_AW-1:0] write_addr_o  [2],
    output tail_entry_t               write_data_o  [2]
);

  // Initialization. The last clearing write leaves the registered write port one cycle
  // after its count and a read in that cycle still sees the old entry, so ready waits two
  // cycles more.
  logic [BANK_AW:0] init_count_q;
  logic             init_writing;
  logic [      1:0] init_wait_q;

  assign init_writing   = !init_count_q[BANK_AW];
  assign init_writing_o = init_writing;
  assign init_count_o   = init_count_q[BANK_AW-1:0];
  assign init_done_o    = init_wait_q[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_count_q <= '0;
      init_wait_q  <= '0;
    end else begin
      if (init_writing) begin
        init_count_q <= init_count_q + 1'b1;
      end
      init_wait_q <= {init_wait_q[0], !init_writing};
    end
  end

  // The link's write wins over the others and needs no register of its own, because L2
  // holds the same link in the next cycle. A buffer write of the linking domain is
  // cancelled only when the link writes, so the other writers' decision does not wait for
  // the stall. Without a write the address follows L1, as the RAM ignores it then.
  tail_entry_t               other_data  [2];
  logic                      other_we_q  [2];
  logic        [BANK_AW-1:0] other_addr_q[2];
  tail_entry_t               other_data_q[2];

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      other_we_o[b]   = 1'b0;
      other_addr_o[b] = l1_index_i;
      other_data[b]   = '0;
      if (init_writing) begin
        other_we_o[b]   = 1'b1;
        other_addr_o[b] = init_count_q[BANK_AW-1:0];
      end else if (buf_valid_i && (int'(buf_domain_i[0]) == b)) begin
        other_we_o[b]   = 1'b1;
        other_addr_o[b] = buf_domain_i[DOMAIN_W-1:1];
        other_data[b]   = buf_entry_i;
      end

      l2_write_o[b] = l2_valid_i && (int'(l2_domain_i[0]) == b);
      write_en_o[b] = l2_write_o[b] || other_we_q[b];
      if (l2_write_o[b]) begin
        write_addr_o[b]       = l2_domain_i[DOMAIN_W-1:1];
        write_data_o[b]       = '0;
        write_data_o[b].valid = 1'b1;
        write_data_o[b].tail  = l2_thread_i;
      end else begin
        write_addr_o[b] = other_addr_q[b];
        write_data_o[b] = other_data_q[b];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      other_we_q   <= '{default: '0};
      other_addr_q <= '{default: '0};
      other_data_q <= '{default: '0};
    end else begin
      other_we_q   <= other_we_o;
      other_addr_q <= other_addr_o;
      other_data_q <= other_data;
    end
  end

  assign other_we_q_o   = other_we_q;
  assign other_addr_q_o = other_addr_q;
  assign other_data_q_o = other_data_q;

endmodule
