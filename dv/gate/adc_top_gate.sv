// The synthesized netlist under the RTL's name and parameter, for the top-level testbench
module adc_top
  import adc_pkg::*;
#(
`ifdef ADC_EGRESS
    parameter build_e BUILD = BUILD_EGRESS
`else
    parameter build_e BUILD = BUILD_INGRESS
`endif
) (
    input logic clk_i,
    input logic rst_ni,

    // Data descriptors
    input  logic              s_data_tvalid_i,
    output logic              s_data_tready_o,
    input  logic [AXIS_W-1:0] s_data_tdata_i,

    // Control descriptors
    input  logic              s_ctrl_tvalid_i,
    output logic              s_ctrl_tready_o,
    input  logic [AXIS_W-1:0] s_ctrl_tdata_i,

    // Timer events
    input  logic              s_tmr_tvalid_i,
    output logic              s_tmr_tready_o,
    input  logic [AXIS_W-1:0] s_tmr_tdata_i,

    // Dispatch bus
    output logic      dsp_valid_o,
    input  logic      dsp_ready_i,
    output dispatch_t dsp_data_o,

    // Completions, lower half of the threads
    input  logic        cmp0_valid_i,
    output logic        cmp0_ready_o,
    input  completion_t cmp0_data_i,

    // Completions, upper half of the threads
    input  logic        cmp1_valid_i,
    output logic        cmp1_ready_o,
    input  completion_t cmp1_data_i,

    // Semaphore requests
    input  logic     sem_req_valid_i,
    output logic     sem_req_ready_o,
    input  sem_req_t sem_req_data_i,

    // Semaphore releases and skips
    input  logic     sem_rel_valid_i,
    output logic     sem_rel_ready_o,
    input  sem_rel_t sem_rel_data_i,

    // Semaphore grants
    output logic     sem_gnt_valid_o,
    input  logic     sem_gnt_ready_i,
    output sem_gnt_t sem_gnt_data_o,

    // Records to the queue manager
    output logic                   m_enq_tvalid_o,
    input  logic                   m_enq_tready_i,
    output logic [     AXIS_W-1:0] m_enq_tdata_o,
    output logic [AXIS_KEEP_W-1:0] m_enq_tkeep_o,

    // Registers
    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [  APB_ADDR_W-1:0] apb_paddr_i,
    input  logic [  APB_DATA_W-1:0] apb_pwdata_i,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb_i,
    input  logic [             2:0] apb_pprot_i,
    output logic                    apb_pready_o,
    output logic [  APB_DATA_W-1:0] apb_prdata_o,
    output logic                    apb_pslverr_o,

    output logic irq_o
);

  // The build is fixed when the netlist is made, so BUILD only documents it here
  adc_top_netlist u_netlist (.*);

endmodule
