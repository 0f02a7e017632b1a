// Dispatch and completion engine, top level of both builds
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

  // Reset
  logic                        rst_n;

  // Input queues to dispatcher
  logic                        desc_valid;
  logic                        desc_ready;
  desc_t                       desc;
  class_e                      desc_class;

  // Dispatcher to tracker
  logic                        link_valid;
  logic                        link_ready;
  link_req_t                   link;
  logic                        linked_valid;
  thread_t                     linked_thread;
  thread_mask_t                free_set;
  logic         [  EPOCHS-1:0] epoch_live;

  // Dispatch handshake to the watchdog
  logic                        dispatch_fire;
  thread_t                     dispatch_thread;
  stamp_t                      dispatch_stamp;

  // Tracker to enqueue arbiter
  logic         [         1:0] rel_valid;
  logic                        rel_ready;
  release_t                    rel                  [               2];

  // Thread state seen by the semaphore unit
  thread_mask_t                thr_running;
  thread_mask_t                thr_turn;
  thread_mask_t                thr_passed;
  stamp_t                      thr_stamp            [     NUM_THREADS];
  logic                        pass_valid;
  thread_t                     pass_thread;
  thread_end_t                 thread_end           [       END_SLOTS];

  // Watchdog expiry
  logic                        expire_valid;
  thread_t                     expire_thread;
  stamp_t                      expire_stamp;

  // Error events
  err_event_t                  trk_err              [               4];
  err_event_t                  sem_err              [               2];

  // Status and configuration
  logic                        init_done;
  logic                        dispatch_enable;
  thread_mask_t                thread_enable;
  logic         [STARVE_W-1:0] starve_limit;
  logic         [  WDOG_W-1:0] wdog_limit;
  logic                        qrel_valid;
  thread_t                     qrel_thread;
  logic         [  THREAD_W:0] inflight_count;
  logic         [  THREAD_W:0] free_count;
  logic         [  THREAD_W:0] quar_count;
  thread_mask_t                quar_mask;

  // Error log
  logic                        log_valid;
  err_log_t                    log_entry;
  logic                        log_pop;
  logic         [         5:0] log_count;
  logic                        log_overflow;
  logic                        log_overflow_clear;

  // Counter events
  logic                        dispatch_count_valid;
  class_e                      dispatch_count_class;
  logic         [         1:0] rec_count            [REC_STATUS_KINDS];
  logic                        retag_count;
  logic                        grant_count;
  logic                        auto_release_count;
  logic         [         2:0] err_count            [       ERR_KINDS];

  adc_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  adc_inq u_inq (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .accept_i       (init_done),
      .starve_limit_i (starve_limit),
      .s_data_tvalid_i(s_data_tvalid_i),
      .s_data_tready_o(s_data_tready_o),
      .s_data_tdata_i (s_data_tdata_i),
      .s_ctrl_tvalid_i(s_ctrl_tvalid_i),
      .s_ctrl_tready_o(s_ctrl_tready_o),
      .s_ctrl_tdata_i (s_ctrl_tdata_i),
      .s_tmr_tvalid_i (s_tmr_tvalid_i),
      .s_tmr_tready_o (s_tmr_tready_o),
      .s_tmr_tdata_i  (s_tmr_tdata_i),
      .desc_valid_o   (desc_valid),
      .desc_ready_i   (desc_ready),
      .desc_o         (desc),
      .desc_class_o   (desc_class)
  );

  adc_dsp u_dsp (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .enable_i              (dispatch_enable),
      .thread_enable_i       (thread_enable),
      .desc_valid_i          (desc_valid),
      .desc_ready_o          (desc_ready),
      .desc_i                (desc),
      .desc_class_i          (desc_class),
      .free_set_i            (free_set),
      .epoch_live_i          (epoch_live),
      .link_valid_o          (link_valid),
      .link_ready_i          (link_ready),
      .link_o                (link),
      .linked_valid_i        (linked_valid),
      .linked_thread_i       (linked_thread),
      .dsp_valid_o           (dsp_valid_o),
      .dsp_ready_i           (dsp_ready_i),
      .dsp_data_o            (dsp_data_o),
      .dispatch_fire_o       (dispatch_fire),
      .dispatch_thread_o     (dispatch_thread),
      .dispatch_stamp_o      (dispatch_stamp),
      .free_count_o          (free_count),
      .dispatch_count_valid_o(dispatch_count_valid),
      .dispatch_count_class_o(dispatch_count_class)
  );

  // Offers of the tracker's commit, one per source and one for none
  localparam int unsigned REL_OFFERS = int'(adc_trk_pkg::SRC_DIRECT1) + 1;

  logic     [           1:0] rel_offer_valid[REL_OFFERS];
  release_t                  rel_offer      [REL_OFFERS];
  logic     [REL_OFFERS-1:0] rel_offer_pick;

  adc_trk #(
      .BUILD(BUILD)
  ) u_trk (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .init_done_o     (init_done),
      .link_valid_i    (link_valid),
      .link_ready_o    (link_ready),
      .link_i          (link),
      .linked_valid_o  (linked_valid),
      .linked_thread_o (linked_thread),
      .epoch_live_o    (epoch_live),
      .cmp0_valid_i    (cmp0_valid_i),
      .cmp0_ready_o    (cmp0_ready_o),
      .cmp0_data_i     (cmp0_data_i),
      .cmp1_valid_i    (cmp1_valid_i),
      .cmp1_ready_o    (cmp1_ready_o),
      .cmp1_data_i     (cmp1_data_i),
      .expire_valid_i  (expire_valid),
      .expire_thread_i (expire_thread),
      .expire_stamp_i  (expire_stamp),
      .rel_valid_o     (rel_valid),
      .rel_ready_i     (rel_ready),
      .rel_o           (rel),
      .offer_valid_o   (rel_offer_valid),
      .offer_o         (rel_offer),
      .offer_pick_o    (rel_offer_pick),
      .free_set_o      (free_set),
      .thr_running_o   (thr_running),
      .thr_turn_o      (thr_turn),
      .thr_passed_o    (thr_passed),
      .thr_stamp_o     (thr_stamp),
      .pass_valid_i    (pass_valid),
      .pass_thread_i   (pass_thread),
      .thread_end_o    (thread_end),
      .qrel_valid_i    (qrel_valid),
      .qrel_thread_i   (qrel_thread),
      .err_o           (trk_err),
      .inflight_count_o(inflight_count),
      .quar_count_o    (quar_count),
      .quar_mask_o     (quar_mask),
      .retag_count_o   (retag_count)
  );

  adc_sem u_sem (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .accept_i            (init_done),
      .sem_req_valid_i     (sem_req_valid_i),
      .sem_req_ready_o     (sem_req_ready_o),
      .sem_req_data_i      (sem_req_data_i),
      .sem_rel_valid_i     (sem_rel_valid_i),
      .sem_rel_ready_o     (sem_rel_ready_o),
      .sem_rel_data_i      (sem_rel_data_i),
      .sem_gnt_valid_o     (sem_gnt_valid_o),
      .sem_gnt_ready_i     (sem_gnt_ready_i),
      .sem_gnt_data_o      (sem_gnt_data_o),
      .thr_running_i       (thr_running),
      .thr_turn_i          (thr_turn),
      .thr_passed_i        (thr_passed),
      .thr_stamp_i         (thr_stamp),
      .pass_valid_o        (pass_valid),
      .pass_thread_o       (pass_thread),
      .thread_end_i        (thread_end),
      .err_o               (sem_err),
      .grant_count_o       (grant_count),
      .auto_release_count_o(auto_release_count)
  );

  adc_err u_err (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .wdog_limit_i        (wdog_limit),
      .dispatch_fire_i     (dispatch_fire),
      .dispatch_thread_i   (dispatch_thread),
      .dispatch_stamp_i    (dispatch_stamp),
      .thread_end_i        (thread_end),
      .expire_valid_o      (expire_valid),
      .expire_thread_o     (expire_thread),
      .expire_stamp_o      (expire_stamp),
      .trk_err_i           (trk_err),
      .sem_err_i           (sem_err),
      .log_valid_o         (log_valid),
      .log_entry_o         (log_entry),
      .log_pop_i           (log_pop),
      .log_count_o         (log_count),
      .log_overflow_o      (log_overflow),
      .log_overflow_clear_i(log_overflow_clear),
      .err_count_o         (err_count)
  );

  adc_enq #(
      .BUILD (BUILD),
      .OFFERS(REL_OFFERS)
  ) u_enq (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .rel_valid_i   (rel_valid),
      .rel_ready_o   (rel_ready),
      .rel_i         (rel),
      .offer_valid_i (rel_offer_valid),
      .offer_i       (rel_offer),
      .offer_pick_i  (rel_offer_pick),
      .m_enq_tvalid_o(m_enq_tvalid_o),
      .m_enq_tready_i(m_enq_tready_i),
      .m_enq_tdata_o (m_enq_tdata_o),
      .m_enq_tkeep_o (m_enq_tkeep_o),
      .rec_count_o   (rec_count)
  );

  adc_regs #(
      .BUILD(BUILD)
  ) u_regs (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .apb_psel_i            (apb_psel_i),
      .apb_penable_i         (apb_penable_i),
      .apb_pwrite_i          (apb_pwrite_i),
      .apb_paddr_i           (apb_paddr_i),
      .apb_pwdata_i          (apb_pwdata_i),
      .apb_pstrb_i           (apb_pstrb_i),
      .apb_pprot_i           (apb_pprot_i),
      .apb_pready_o          (apb_pready_o),
      .apb_prdata_o          (apb_prdata_o),
      .apb_pslverr_o         (apb_pslverr_o),
      .dispatch_enable_o     (dispatch_enable),
      .thread_enable_o       (thread_enable),
      .starve_limit_o        (starve_limit),
      .wdog_limit_o          (wdog_limit),
      .qrel_valid_o          (qrel_valid),
      .qrel_thread_o         (qrel_thread),
      .init_done_i           (init_done),
      .inflight_count_i      (inflight_count),
      .free_count_i          (free_count),
      .quar_count_i          (quar_count),
      .quar_mask_i           (quar_mask),
      .log_valid_i           (log_valid),
      .log_entry_i           (log_entry),
      .log_pop_o             (log_pop),
      .log_count_i           (log_count),
      .log_overflow_i        (log_overflow),
      .log_overflow_clear_o  (log_overflow_clear),
      .dispatch_count_valid_i(dispatch_count_valid),
      .dispatch_count_class_i(dispatch_count_class),
      .rec_count_i           (rec_count),
      .retag_count_i         (retag_count),
      .grant_count_i         (grant_count),
      .auto_release_count_i  (auto_release_count),
      .err_count_i           (err_count),
      .irq_o                 (irq_o)
  );

endmodule
