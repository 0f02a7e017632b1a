// Signal bundle between the testbench agents and the engine's top ports
interface adc_tb_if
  import adc_pkg::*;
(
  input logic clk_i
);

  logic rst_ni;

  logic                    s_data_tvalid;
  logic                    s_data_tready;
  logic [AXIS_W-1:0]       s_data_tdata;
  logic                    s_ctrl_tvalid;
  logic                    s_ctrl_tready;
  logic [AXIS_W-1:0]       s_ctrl_tdata;
  logic                    s_tmr_tvalid;
  logic                    s_tmr_tready;
  logic [AXIS_W-1:0]       s_tmr_tdata;

  logic                    dsp_valid;
  logic                    dsp_ready;
  dispatch_t               dsp_data;

  logic                    cmp0_valid;
  logic                    cmp0_ready;
  completion_t             cmp0_data;
  logic                    cmp1_valid;
  logic                    cmp1_ready;
  completion_t             cmp1_data;

  logic                    sem_req_valid;
  logic                    sem_req_ready;
  sem_req_t                sem_req_data;
  logic                    sem_rel_valid;
  logic                    sem_rel_ready;
  sem_rel_t                sem_rel_data;
  logic                    sem_gnt_valid;
  logic                    sem_gnt_ready;
  sem_gnt_t                sem_gnt_data;

  logic                    m_enq_tvalid;
  logic                    m_enq_tready;
  logic [AXIS_W-1:0]       m_enq_tdata;
  logic [AXIS_KEEP_W-1:0]  m_enq_tkeep;

  logic                    apb_psel;
  logic                    apb_penable;
  logic                    apb_pwrite;
  logic [APB_ADDR_W-1:0]   apb_paddr;
  logic [APB_DATA_W-1:0]   apb_pwdata;
  logic [APB_DATA_W/8-1:0] apb_pstrb;
  logic [2:0]              apb_pprot;
  logic                    apb_pready;
  logic [APB_DATA_W-1:0]   apb_prdata;
  logic                    apb_pslverr;

  logic                    irq;

endinterface
