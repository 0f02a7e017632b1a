// Reset from an unknown state: every control output must be 0 or 1 once reset has acted
module tb_gate_reset;
  import adc_pkg::*;

  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned DEFAULT_CYCLES = 1000;
  localparam int unsigned CONTROLS = 13;

  logic clk;
  logic rst_n;

  // Inputs held idle, with every downstream ready
  logic [      AXIS_W-1:0] axis_zero;
  dispatch_t               dsp_data;
  completion_t             completion_zero;
  sem_req_t                sem_req_zero;
  sem_rel_t                sem_rel_zero;
  sem_gnt_t                sem_gnt_data;
  logic [      AXIS_W-1:0] enq_data;
  logic [ AXIS_KEEP_W-1:0] enq_keep;
  logic [  APB_DATA_W-1:0] apb_rdata;

  // Control outputs
  logic                    s_data_tready;
  logic                    s_ctrl_tready;
  logic                    s_tmr_tready;
  logic                    dsp_valid;
  logic                    cmp0_ready;
  logic                    cmp1_ready;
  logic                    sem_req_ready;
  logic                    sem_rel_ready;
  logic                    sem_gnt_valid;
  logic                    enq_valid;
  logic                    apb_ready;
  logic                    apb_slverr;
  logic                    irq;
  logic [    CONTROLS-1:0] controls;

  assign axis_zero       = '0;
  assign completion_zero = '0;
  assign sem_req_zero    = '0;
  assign sem_rel_zero    = '0;

  assign controls = {
    s_data_tready,
    s_ctrl_tready,
    s_tmr_tready,
    dsp_valid,
    cmp0_ready,
    cmp1_ready,
    sem_req_ready,
    sem_rel_ready,
    sem_gnt_valid,
    enq_valid,
    apb_ready,
    apb_slverr,
    irq
  };

  adc_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_data_tvalid_i(1'b0),
      .s_data_tready_o(s_data_tready),
      .s_data_tdata_i (axis_zero),
      .s_ctrl_tvalid_i(1'b0),
      .s_ctrl_tready_o(s_ctrl_tready),
      .s_ctrl_tdata_i (axis_zero),
      .s_tmr_tvalid_i (1'b0),
      .s_tmr_tready_o (s_tmr_tready),
      .s_tmr_tdata_i  (axis_zero),
      .dsp_valid_o    (dsp_valid),
      .dsp_ready_i    (1'b1),
      .dsp_data_o     (dsp_data),
      .cmp0_valid_i   (1'b0),
      .cmp0_ready_o   (cmp0_ready),
      .cmp0_data_i    (completion_zero),
      .cmp1_valid_i   (1'b0),
      .cmp1_ready_o   (cmp1_ready),
      .cmp1_data_i    (completion_zero),
      .sem_req_valid_i(1'b0),
      .sem_req_ready_o(sem_req_ready),
      .sem_req_data_i (sem_req_zero),
      .sem_rel_valid_i(1'b0),
      .sem_rel_ready_o(sem_rel_ready),
      .sem_rel_data_i (sem_rel_zero),
      .sem_gnt_valid_o(sem_gnt_valid),
      .sem_gnt_ready_i(1'b1),
      .sem_gnt_data_o (sem_gnt_data),
      .m_enq_tvalid_o (enq_valid),
      .m_enq_tready_i (1'b1),
      .m_enq_tdata_o  (enq_data),
      .m_enq_tkeep_o  (enq_keep),
      .apb_psel_i     (1'b0),
      .apb_penable_i  (1'b0),
      .apb_pwrite_i   (1'b0),
      .apb_paddr_i    ('0),
      .apb_pwdata_i   ('0),
      .apb_pstrb_i    ('0),
      .apb_pprot_i    ('0),
      .apb_pready_o   (apb_ready),
      .apb_prdata_o   (apb_rdata),
      .apb_pslverr_o  (apb_slverr),
      .irq_o          (irq)
  );

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  int unsigned checks = 0;
  int unsigned errors = 0;

  // Sampled on the falling edge, away from the flops' updates
  task automatic check_controls(string phase);
    checks++;
    if ($isunknown(controls)) begin
      errors++;
      if (errors <= 10) begin
        $error("%s: control outputs not known: %b", phase, controls);
      end
    end
  endtask

  initial begin
    int unsigned cycles;

    if (!$value$plusargs("CYCLES=%d", cycles)) begin
      cycles = DEFAULT_CYCLES;
    end

    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    check_controls("in reset");

    rst_n = 1'b1;
    for (int cycle = 1; cycle <= int'(cycles); cycle++) begin
      @(negedge clk);
      check_controls($sformatf("cycle %0d after release", cycle));
    end

    if (errors == 0) begin
      $display("reset check: %0d control outputs known on all %0d cycles", CONTROLS, checks);
    end else begin
      $error("reset check: %0d of %0d cycles with an unknown control output", errors, checks);
    end
    $finish;
  end

endmodule
