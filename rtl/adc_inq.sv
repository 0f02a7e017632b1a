// Input queues for the data, control and timer descriptor streams.
// Each stream lands in its own four-entry FIFO, and the arbiter offers one head to the
// dispatcher: control first, then timer, then data, except that a data head which has seen
// starve_limit_i other descriptors go ahead of it goes next. The offered class is held until
// the dispatcher takes it, so the payload never changes under a waiting valid.
module adc_inq
  import adc_pkg::*;
(
    input logic                clk_i,
    // The assertion macros also sample the reset, in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input logic                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic                accept_i,
    input logic [STARVE_W-1:0] starve_limit_i,

    input  logic              s_data_tvalid_i,
    output logic              s_data_tready_o,
    input  logic [AXIS_W-1:0] s_data_tdata_i,

    input  logic              s_ctrl_tvalid_i,
    output logic              s_ctrl_tready_o,
    input  logic [AXIS_W-1:0] s_ctrl_tdata_i,

    input  logic              s_tmr_tvalid_i,
    output logic              s_tmr_tready_o,
    input  logic [AXIS_W-1:0] s_tmr_tdata_i,

    output logic   desc_valid_o,
    input  logic   desc_ready_i,
    output desc_t  desc_o,
    output class_e desc_class_o
);

  `include "adc_assert.svh"

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned CLASSES = 3;

  // Class FIFOs, indexed by class_e
  logic [CLASSES-1:0]             in_valid;
  logic [CLASSES-1:0]             in_ready;
  logic [CLASSES-1:0][AXIS_W-1:0] in_data;
  logic [CLASSES-1:0]             push;
  logic [CLASSES-1:0]             pop;
  logic [CLASSES-1:0]             full;
  logic [CLASSES-1:0]             empty;
  logic [CLASSES-1:0][AXIS_W-1:0] head;

  assign in_valid[CLASS_DATA]  = s_data_tvalid_i;
  assign in_valid[CLASS_CTRL]  = s_ctrl_tvalid_i;
  assign in_valid[CLASS_TIMER] = s_tmr_tvalid_i;
  assign in_data[CLASS_DATA]   = s_data_tdata_i;
  assign in_data[CLASS_CTRL]   = s_ctrl_tdata_i;
  assign in_data[CLASS_TIMER]  = s_tmr_tdata_i;
  assign s_data_tready_o       = in_ready[CLASS_DATA];
  assign s_ctrl_tready_o       = in_ready[CLASS_CTRL];
  assign s_tmr_tready_o        = in_ready[CLASS_TIMER];

  // Intake opens one cycle after reset, so that no beat is taken while the queues are held
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  for (genvar cls = 0; cls < CLASSES; cls++) begin : g_queue
    logic [QUEUE_COUNT_W-1:0] count;

    assign in_ready[cls] = open_q && accept_i && !full[cls];
    assign push[cls]     = in_valid[cls] && in_ready[cls];

    adc_fifo #(
        .WIDTH(AXIS_W),
        .DEPTH(QUEUE_DEPTH)
    ) u_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (push[cls]),
        .data_i (in_data[cls]),
        .full_o (full[cls]),
        .pop_i  (pop[cls]),
        .data_o (head[cls]),
        .empty_o(empty[cls]),
        .count_o(count)
    );

    // Only full and empty are used here
    logic unused_count;
    assign unused_count = ^count;
  end

  // Arbitration
  logic   [STARVE_W-1:0] data_wait_d;
  logic   [STARVE_W-1:0] data_wait_q;
  logic                  hold_d;
  logic                  hold_q;
  class_e                hold_class_d;
  class_e                hold_class_q;
  logic                  data_urgent;
  class_e                pick_class;
  class_e                sel_class;
  logic                  fire;

  assign data_urgent = !empty[CLASS_DATA] && (data_wait_q >= starve_limit_i);

  always_comb begin
    if (data_urgent) begin
      pick_class = CLASS_DATA;
    end else if (!empty[CLASS_CTRL]) begin
      pick_class = CLASS_CTRL;
    end else if (!empty[CLASS_TIMER]) begin
      pick_class = CLASS_TIMER;
    end else begin
      pick_class = CLASS_DATA;
    end
  end

  assign sel_class    = hold_q ? hold_class_q : pick_class;
  assign desc_valid_o = !(&empty);
  assign desc_class_o = sel_class;
  assign fire         = desc_valid_o && desc_ready_i;

  always_comb begin
    pop = '0;
    unique case (sel_class)
      CLASS_CTRL: begin
        desc_o          = desc_t'(head[CLASS_CTRL]);
        pop[CLASS_CTRL] = fire;
      end
      CLASS_TIMER: begin
        desc_o           = desc_t'(head[CLASS_TIMER]);
        pop[CLASS_TIMER] = fire;
      end
      default: begin
        desc_o          = desc_t'(head[CLASS_DATA]);
        pop[CLASS_DATA] = fire;
      end
    endcase
  end

  // Hold the offered class while the dispatcher is not ready
  assign hold_d       = desc_valid_o && !desc_ready_i;
  assign hold_class_d = sel_class;

  // Other descriptors sent while a data head waits, saturating
  always_comb begin
    data_wait_d = data_wait_q;
    if (fire && sel_class == CLASS_DATA) begin
      data_wait_d = '0;
    end else if (empty[CLASS_DATA]) begin
      data_wait_d = '0;
    end else if (fire && data_wait_q != '1) begin
      data_wait_d = data_wait_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_wait_q  <= '0;
      hold_q       <= 1'b0;
      hold_class_q <= CLASS_DATA;
    end else begin
      data_wait_q  <= data_wait_d;
      hold_q       <= hold_d;
      hold_class_q <= hold_class_d;
    end
  end

  // Input streams
  `ADC_HANDSHAKE(DataStable, s_data_tvalid_i, s_data_tready_o, s_data_tdata_i)
  `ADC_HANDSHAKE(CtrlStable, s_ctrl_tvalid_i, s_ctrl_tready_o, s_ctrl_tdata_i)
  `ADC_HANDSHAKE(TimerStable, s_tmr_tvalid_i, s_tmr_tready_o, s_tmr_tdata_i)
  `ADC_NEVER(ReadyWhileClosed, !accept_i && (s_data_tready_o || s_ctrl_tready_o || s_tmr_tready_o))

  // Descriptor channel
  `ADC_HANDSHAKE(DescStable, desc_valid_o, desc_ready_i, {desc_o, desc_class_o})
  `ADC_KNOWN(DescKnown, desc_valid_o, desc_class_o)
  `ADC_NEVER(HeldClassEmpty, hold_q && empty[hold_class_q])
  `ADC_NEVER(UrgentDataPassed, fire && data_urgent && !hold_q && sel_class != CLASS_DATA)
  `ADC_COVER(DataStarved, fire && data_urgent && !empty[CLASS_CTRL])

endmodule
