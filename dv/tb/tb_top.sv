// Top-level testbench of the dispatch and completion engine
module tb_top;
  import adc_pkg::*;
  import adc_tb_pkg::*;

`ifdef ADC_EGRESS
  parameter build_e BUILD = BUILD_EGRESS;
`else
  parameter build_e BUILD = BUILD_INGRESS;
`endif

  localparam int unsigned HALF_PERIOD = 5;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  adc_tb_if vif (.clk_i(clk));

  adc_top #(
    .BUILD (BUILD)
  ) u_dut (
    .clk_i           (clk),
    .rst_ni          (vif.rst_ni),
    .s_data_tvalid_i (vif.s_data_tvalid),
    .s_data_tready_o (vif.s_data_tready),
    .s_data_tdata_i  (vif.s_data_tdata),
    .s_ctrl_tvalid_i (vif.s_ctrl_tvalid),
    .s_ctrl_tready_o (vif.s_ctrl_tready),
    .s_ctrl_tdata_i  (vif.s_ctrl_tdata),
    .s_tmr_tvalid_i  (vif.s_tmr_tvalid),
    .s_tmr_tready_o  (vif.s_tmr_tready),
    .s_tmr_tdata_i   (vif.s_tmr_tdata),
    .dsp_valid_o     (vif.dsp_valid),
    .dsp_ready_i     (vif.dsp_ready),
    .dsp_data_o      (vif.dsp_data),
    .cmp0_valid_i    (vif.cmp0_valid),
    .cmp0_ready_o    (vif.cmp0_ready),
    .cmp0_data_i     (vif.cmp0_data),
    .cmp1_valid_i    (vif.cmp1_valid),
    .cmp1_ready_o    (vif.cmp1_ready),
    .cmp1_data_i     (vif.cmp1_data),
    .sem_req_valid_i (vif.sem_req_valid),
    .sem_req_ready_o (vif.sem_req_ready),
    .sem_req_data_i  (vif.sem_req_data),
    .sem_rel_valid_i (vif.sem_rel_valid),
    .sem_rel_ready_o (vif.sem_rel_ready),
    .sem_rel_data_i  (vif.sem_rel_data),
    .sem_gnt_valid_o (vif.sem_gnt_valid),
    .sem_gnt_ready_i (vif.sem_gnt_ready),
    .sem_gnt_data_o  (vif.sem_gnt_data),
    .m_enq_tvalid_o  (vif.m_enq_tvalid),
    .m_enq_tready_i  (vif.m_enq_tready),
    .m_enq_tdata_o   (vif.m_enq_tdata),
    .m_enq_tkeep_o   (vif.m_enq_tkeep),
    .apb_psel_i      (vif.apb_psel),
    .apb_penable_i   (vif.apb_penable),
    .apb_pwrite_i    (vif.apb_pwrite),
    .apb_paddr_i     (vif.apb_paddr),
    .apb_pwdata_i    (vif.apb_pwdata),
    .apb_pstrb_i     (vif.apb_pstrb),
    .apb_pprot_i     (vif.apb_pprot),
    .apb_pready_o    (vif.apb_pready),
    .apb_prdata_o    (vif.apb_prdata),
    .apb_pslverr_o   (vif.apb_pslverr),
    .irq_o           (vif.irq)
  );

  // Handshake rules at every port
  `define TB_HANDSHAKE(name, valid, ready, data) \
    name: assert property (@(posedge clk) disable iff (!vif.rst_ni) \
      ((valid) && !(ready)) |=> ((valid) && $stable(data))) \
      else adc_tb_report::error(`"handshake rule broken: name`");

  `TB_HANDSHAKE(hs_data, vif.s_data_tvalid, vif.s_data_tready, vif.s_data_tdata)
  `TB_HANDSHAKE(hs_ctrl, vif.s_ctrl_tvalid, vif.s_ctrl_tready, vif.s_ctrl_tdata)
  `TB_HANDSHAKE(hs_tmr, vif.s_tmr_tvalid, vif.s_tmr_tready, vif.s_tmr_tdata)
  `TB_HANDSHAKE(hs_dsp, vif.dsp_valid, vif.dsp_ready, vif.dsp_data)
  `TB_HANDSHAKE(hs_cmp0, vif.cmp0_valid, vif.cmp0_ready, vif.cmp0_data)
  `TB_HANDSHAKE(hs_cmp1, vif.cmp1_valid, vif.cmp1_ready, vif.cmp1_data)
  `TB_HANDSHAKE(hs_sem_req, vif.sem_req_valid, vif.sem_req_ready, vif.sem_req_data)
  `TB_HANDSHAKE(hs_sem_rel, vif.sem_rel_valid, vif.sem_rel_ready, vif.sem_rel_data)
  `TB_HANDSHAKE(hs_sem_gnt, vif.sem_gnt_valid, vif.sem_gnt_ready, vif.sem_gnt_data)
  `TB_HANDSHAKE(hs_enq, vif.m_enq_tvalid, vif.m_enq_tready, {vif.m_enq_tdata, vif.m_enq_tkeep})
  `TB_HANDSHAKE(hs_apb, vif.apb_psel && vif.apb_penable, vif.apb_pready,
                {vif.apb_paddr, vif.apb_pwrite, vif.apb_pwdata})

  // Outputs known while valid
  known_outputs: assert property (@(posedge clk) disable iff (!vif.rst_ni)
    !$isunknown({vif.dsp_valid, vif.m_enq_tvalid, vif.sem_gnt_valid, vif.s_data_tready, vif.s_ctrl_tready,
                 vif.s_tmr_tready, vif.cmp0_ready, vif.cmp1_ready, vif.sem_req_ready, vif.sem_rel_ready,
                 vif.apb_pready, vif.irq}))
    else adc_tb_report::error("control output unknown");
  known_dsp: assert property (@(posedge clk) disable iff (!vif.rst_ni) vif.dsp_valid |-> !$isunknown(vif.dsp_data))
    else adc_tb_report::error("dispatch payload unknown");
  known_gnt: assert property (@(posedge clk) disable iff (!vif.rst_ni) vif.sem_gnt_valid |-> !$isunknown(vif.sem_gnt_data))
    else adc_tb_report::error("grant payload unknown");
  known_enq: assert property (@(posedge clk) disable iff (!vif.rst_ni)
    vif.m_enq_tvalid |-> !$isunknown({vif.m_enq_tdata, vif.m_enq_tkeep}))
    else adc_tb_report::error("record beat unknown");

  // Outputs quiet while the reset input is low, from its second clock edge on
  int unsigned reset_edges = 0;
  always @(posedge clk) reset_edges <= vif.rst_ni ? 0 : reset_edges + 1;

  quiet_in_reset: assert property (@(posedge clk) (!vif.rst_ni && reset_edges >= 1) |->
    !(vif.dsp_valid || vif.m_enq_tvalid || vif.sem_gnt_valid || vif.s_data_tready || vif.s_ctrl_tready ||
      vif.s_tmr_tready || vif.cmp0_ready || vif.cmp1_ready || vif.sem_req_ready || vif.sem_rel_ready))
    else adc_tb_report::error("port active while reset is asserted");

  // Test state
  adc_tb_cfg cfg;
  adc_tb_env env;
  string     test_name;
  int unsigned seed;
  int unsigned packets;
  longint    max_cycles;
  cycle_t    cycle;
  event      tick;
  bit        test_done;

  // One sample and one drive per clock
  task automatic run_cycles();
    forever begin
      @(posedge clk);
      cycle++;
      #1;
      env.drive();
      #3;
      env.sample(cycle);
      ->tick;
    end
  endtask

  task automatic step(int unsigned count = 1);
    repeat (count) @(tick);
  endtask

  `include "adc_tb_util.svh"
  `include "adc_tb_tests.svh"
  `include "adc_tb_parts.svh"
  // The coverage sampler reads ports of the tracker and the error unit, which a netlist
  // does not keep
`ifndef ADC_TB_NETLIST
  `include "adc_tb_cov.svh"
`endif

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("PACKETS=%d", packets)) packets = 0;
    if (!$value$plusargs("MAXCYCLES=%d", max_cycles)) max_cycles = 0;
    adc_tb_report::verbose = $test$plusargs("VERBOSE");
    void'($urandom(seed));
    cfg = new();
    cfg.build = BUILD;
    env = new(cfg, vif);
    vif.rst_ni = 1'b1;
    env.in_reset = 1;
    env.drive();
    #1;
    vif.rst_ni = 1'b0;
    $display("NOTE  test %s build %s seed %0d", test_name, BUILD.name(), seed);
    fork
      run_cycles();
      watchdog();
    join_none
    run_part();
    finish_test("");
  end
endmodule
