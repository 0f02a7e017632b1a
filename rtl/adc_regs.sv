// Register block. The APB4 slave decodes the address in the setup phase and
// registers the read data, the error response and the write selects, so every
// access completes in its first access cycle once the block is out of reset and a
// write in that cycle sees only flops, the strobes and the write data. A pop of the
// error log is registered and reaches the log one cycle after its access. Counter
// and interrupt events are registered on entry, so a counter moves one cycle after
// its unit reports an event, and a software write wins over the increment that
// lands with it.
module adc_regs
  import adc_pkg::*;
#(
    parameter build_e BUILD = BUILD_INGRESS
) (
    input logic clk_i,
    // The assertion macros read rst_ni in their disable condition, which is not a flop.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // APB4 slave
    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [  APB_ADDR_W-1:0] apb_paddr_i,
    input  logic [  APB_DATA_W-1:0] apb_pwdata_i,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb_i,
    // Protection attributes carry no meaning for this block.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [             2:0] apb_pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    apb_pready_o,
    output logic [  APB_DATA_W-1:0] apb_prdata_o,
    output logic                    apb_pslverr_o,

    // Configuration
    output logic                        dispatch_enable_o,
    output thread_mask_t                thread_enable_o,
    output logic         [STARVE_W-1:0] starve_limit_o,
    output logic         [  WDOG_W-1:0] wdog_limit_o,
    output logic                        qrel_valid_o,
    output thread_t                     qrel_thread_o,

    // Status
    input logic                      init_done_i,
    input logic         [THREAD_W:0] inflight_count_i,
    input logic         [THREAD_W:0] free_count_i,
    input logic         [THREAD_W:0] quar_count_i,
    input thread_mask_t              quar_mask_i,

    // Error log
    input  logic           log_valid_i,
    input  err_log_t       log_entry_i,
    output logic           log_pop_o,
    input  logic     [5:0] log_count_i,
    input  logic           log_overflow_i,
    output logic           log_overflow_clear_o,

    // Counter events
    input logic         dispatch_count_valid_i,
    input class_e       dispatch_count_class_i,
    input logic   [1:0] rec_count_i           [REC_STATUS_KINDS],
    input logic         retag_count_i,
    input logic         grant_count_i,
    input logic         auto_release_count_i,
    input logic   [2:0] err_count_i           [       ERR_KINDS],

    output logic irq_o
);

  `include "adc_assert.svh"

  localparam int unsigned WORD_W = APB_DATA_W;
  localparam int unsigned STRB_W = APB_DATA_W / 8;
  localparam int unsigned IRQ_W = ERR_KINDS + 1;
  localparam int unsigned IRQ_OVERFLOW = ERR_KINDS;
  localparam int unsigned THREAD_WORDS = NUM_THREADS / WORD_W;
  localparam int unsigned WORD_INDEX_W = 3;
  localparam int unsigned WORD_SLOTS = 2 ** WORD_INDEX_W;
  localparam int unsigned CNT_SLOTS = 32;
  localparam int unsigned CNT_SLOT_W = $clog2(CNT_SLOTS);
  localparam int unsigned INC_W = 3;
  localparam int unsigned LOG_OVERFLOW_BIT = 8;
  localparam int unsigned QREL_THREAD_W = 8;

  // Write selects of the single registers
  localparam int unsigned SEL_CTRL = 0;
  localparam int unsigned SEL_STARVE = 1;
  localparam int unsigned SEL_WDOG = 2;
  localparam int unsigned SEL_QREL = 3;
  localparam int unsigned SEL_IRQ_STATUS = 4;
  localparam int unsigned SEL_IRQ_ENABLE = 5;
  localparam int unsigned SEL_LOG_POP = 6;
  localparam int unsigned SEL_LOG_STATUS = 7;
  localparam int unsigned SEL_COUNT = 8;

  typedef logic [APB_ADDR_W-1:0] addr_t;
  typedef logic [WORD_W-1:0] word_t;

  // Register offsets
  localparam addr_t ADDR_CTRL = 12'h000;
  localparam addr_t ADDR_STATUS = 12'h004;
  localparam addr_t ADDR_THREADS = 12'h008;
  localparam addr_t ADDR_QUAR_COUNT = 12'h00c;
  localparam addr_t ADDR_STARVE_LIMIT = 12'h010;
  localparam addr_t ADDR_WDOG_LIMIT = 12'h014;
  localparam addr_t ADDR_QUAR_RELEASE = 12'h018;
  localparam addr_t ADDR_BUILD = 12'h01c;
  localparam addr_t ADDR_IRQ_STATUS = 12'h020;
  localparam addr_t ADDR_IRQ_ENABLE = 12'h024;
  localparam addr_t ADDR_ERRLOG_DATA = 12'h028;
  localparam addr_t ADDR_ERRLOG_POP = 12'h02c;
  localparam addr_t ADDR_ERRLOG_STATUS = 12'h030;
  localparam addr_t ADDR_THREAD_EN = 12'h040;
  localparam addr_t ADDR_QUAR_STATUS = 12'h060;
  localparam addr_t ADDR_COUNTERS = 12'h100;

  // Reset values
  localparam logic RESET_DISPATCH_EN = 1'b1;
  localparam logic [STARVE_W-1:0] RESET_STARVE_LIMIT = 8'h08;
  localparam logic [WDOG_W-1:0] RESET_WDOG_LIMIT = 20'h10000;
  localparam word_t RESET_THREAD_EN = '1;

  // Counter slots, one word each from ADDR_COUNTERS
  localparam int unsigned SLOT_DISPATCH = 0;
  localparam int unsigned SLOT_REC = 4;
  localparam int unsigned SLOT_RETAG = 12;
  localparam int unsigned SLOT_SEM_GRANT = 13;
  localparam int unsigned SLOT_AUTO_RELEASE = 14;
  localparam int unsigned SLOT_ERR = 16;
  localparam int unsigned SLOT_DISPATCH_COUNT = 3;
  localparam int unsigned SLOT_SEM_COUNT = 3;
  localparam logic [CNT_SLOTS-1:0] SLOT_USED =
      (CNT_SLOTS'((1 << SLOT_DISPATCH_COUNT) - 1) << SLOT_DISPATCH)
      | (CNT_SLOTS'((1 << REC_STATUS_KINDS) - 1) << SLOT_REC)
      | (CNT_SLOTS'((1 << SLOT_SEM_COUNT) - 1) << SLOT_RETAG)
      | (CNT_SLOTS'((1 << ERR_KINDS) - 1) << SLOT_ERR);

  localparam word_t BUILD_VALUE = {
    16'(build_queues(BUILD)), 8'(build_copies(BUILD)), 7'b0, (BUILD == BUILD_EGRESS)
  };

  // Byte lanes of a write
  function automatic word_t merge_bytes(word_t old_value, word_t new_value,
                                        logic [STRB_W-1:0] strobe);
    word_t result;
    for (int b = 0; b < STRB_W; b++) begin
      result[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  function automatic word_t strobe_mask(logic [STRB_W-1:0] strobe);
    word_t result;
    for (int b = 0; b < STRB_W; b++) begin
      result[8*b+:8] = {8{strobe[b]}};
    end
    return result;
  endfunction

  // Error log entry in its register layout, whatever the thread width of the build
  localparam int unsigned LOG_KIND_LSB = 28;
  localparam int unsigned LOG_RESERVED_LSB = 24;
  localparam int unsigned LOG_THREAD_LSB = 16;
  localparam int unsigned LOG_THREAD_W = 8;

  function automatic word_t log_word(err_log_t entry);
    word_t result;
    result                               = '0;
    result[LOG_KIND_LSB+:4]              = entry.kind;
    result[LOG_RESERVED_LSB+:4]          = entry.reserved;
    result[LOG_THREAD_LSB+:LOG_THREAD_W] = LOG_THREAD_W'(entry.thread);
    result[0+:$bits(entry.aux)]          = entry.aux;
    return result;
  endfunction

  // APB state
  logic                       ready_q;
  logic                       ready_d;
  word_t                      rdata_q;
  word_t                      rdata_d;
  logic                       slverr_q;
  logic                       slverr_d;
  logic                       capture;
  logic                       write;
  logic                       write_q;

  // Decode, taken in the setup phase and held for the access phase
  logic                       hit;
  word_t                      read_value;
  logic    [   SEL_COUNT-1:0] sel_d;
  logic    [   SEL_COUNT-1:0] sel_q;
  logic    [  WORD_SLOTS-1:0] thread_sel_d;
  logic    [  WORD_SLOTS-1:0] thread_sel_q;
  logic    [   CNT_SLOTS-1:0] counter_sel_d;
  logic    [   CNT_SLOTS-1:0] counter_write_q;
  logic    [WORD_INDEX_W-1:0] word_index;
  logic    [  CNT_SLOT_W-1:0] slot_index;
  logic                       log_pop_q;
  logic                       log_pop_d;

  // Configuration and interrupt registers
  logic                       dispatch_en_q;
  logic                       dispatch_en_d;
  logic    [    STARVE_W-1:0] starve_q;
  logic    [    STARVE_W-1:0] starve_d;
  logic    [      WDOG_W-1:0] wdog_q;
  logic    [      WDOG_W-1:0] wdog_d;
  word_t                      thread_en_q     [THREAD_WORDS];
  word_t                      thread_en_d     [THREAD_WORDS];
  word_t                      thread_en_word  [  WORD_SLOTS];
  word_t                      quar_word       [  WORD_SLOTS];
  logic    [       IRQ_W-1:0] irq_status_q;
  logic    [       IRQ_W-1:0] irq_status_d;
  logic    [       IRQ_W-1:0] irq_enable_q;
  logic    [       IRQ_W-1:0] irq_enable_d;
  logic    [       IRQ_W-1:0] irq_set_q;
  logic    [       IRQ_W-1:0] irq_set_d;
  logic                       irq_q;
  logic                       overflow_seen_q;
  logic                       qrel_valid_q;
  logic                       qrel_valid_d;
  thread_t                    qrel_thread_q;
  thread_t                    qrel_thread_d;

  // Counters
  logic    [       INC_W-1:0] inc_d           [   CNT_SLOTS];
  logic    [       INC_W-1:0] inc_q           [   CNT_SLOTS];
  word_t                      count_q         [   CNT_SLOTS];
  word_t                      count_d         [   CNT_SLOTS];
  logic    [             8:0] count_low       [   CNT_SLOTS];
  logic    [      STRB_W-1:1] count_carry     [   CNT_SLOTS];

  // Access timing
  //
  // A write is taken from the state captured in the setup phase, so neither PSEL nor
  // PENABLE reaches the write enables. APB4 makes the cycle after the setup phase the
  // access phase, and the protocol assertions below check it.
  always_comb begin
    capture  = apb_psel_i && !ready_q;
    write    = ready_q && write_q;
    ready_d  = capture;
    rdata_d  = (capture && !apb_pwrite_i && hit) ? read_value : '0;
    slverr_d = capture && !hit;
  end

  // Address decode
  always_comb begin
    word_index    = apb_paddr_i[2+:WORD_INDEX_W];
    slot_index    = apb_paddr_i[2+:CNT_SLOT_W];
    sel_d         = '0;
    thread_sel_d  = '0;
    counter_sel_d = '0;
    hit           = 1'b1;
    read_value    = '0;

    if (apb_paddr_i[1:0] != 2'b00) begin
      hit = 1'b0;
    end else if (apb_paddr_i[APB_ADDR_W-1:5] == ADDR_THREAD_EN[APB_ADDR_W-1:5]) begin
      thread_sel_d[word_index] = 1'b1;
      read_value               = thread_en_word[word_index];
    end else if (apb_paddr_i[APB_ADDR_W-1:5] == ADDR_QUAR_STATUS[APB_ADDR_W-1:5]) begin
      read_value = quar_word[word_index];
    end else if (apb_paddr_i[APB_ADDR_W-1:7] == ADDR_COUNTERS[APB_ADDR_W-1:7]) begin
      counter_sel_d[slot_index] = SLOT_USED[slot_index];
      hit                       = SLOT_USED[slot_index];
      read_value                = count_q[slot_index];
    end else begin
      unique case (apb_paddr_i)
        ADDR_CTRL: begin
          sel_d[SEL_CTRL] = 1'b1;
          read_value = WORD_W'(dispatch_en_q);
        end
        ADDR_STATUS:       read_value = WORD_W'(init_done_i);
        ADDR_THREADS:      read_value = (WORD_W'(free_count_i) << 16) | WORD_W'(inflight_count_i);
        ADDR_QUAR_COUNT:   read_value = WORD_W'(quar_count_i);
        ADDR_STARVE_LIMIT: begin
          sel_d[SEL_STARVE] = 1'b1;
          read_value = WORD_W'(starve_q);
        end
        ADDR_WDOG_LIMIT: begin
          sel_d[SEL_WDOG] = 1'b1;
          read_value = WORD_W'(wdog_q);
        end
        ADDR_QUAR_RELEASE: sel_d[SEL_QREL] = 1'b1;
        ADDR_BUILD:        read_value = BUILD_VALUE;
        ADDR_IRQ_STATUS: begin
          sel_d[SEL_IRQ_STATUS] = 1'b1;
          read_value            = WORD_W'(irq_status_q);
        end
        ADDR_IRQ_ENABLE: begin
          sel_d[SEL_IRQ_ENABLE] = 1'b1;
          read_value            = WORD_W'(irq_enable_q);
        end
        ADDR_ERRLOG_DATA:  read_value = log_valid_i ? log_word(log_entry_i) : '0;
        ADDR_ERRLOG_POP:   sel_d[SEL_LOG_POP] = 1'b1;
        ADDR_ERRLOG_STATUS: begin
          sel_d[SEL_LOG_STATUS] = 1'b1;
          read_value = (WORD_W'(log_overflow_i) << LOG_OVERFLOW_BIT) | WORD_W'(log_count_i);
        end
        default:           hit = 1'b0;
      endcase
    end
  end

  // Configuration writes
  always_comb begin
    dispatch_en_d = dispatch_en_q;
    starve_d = starve_q;
    wdog_d = wdog_q;
    irq_enable_d = irq_enable_q;
    // A thread number the build does not have names no quarantined thread.
    qrel_valid_d = write && sel_q[SEL_QREL] &&
        ({1'b0, apb_pwdata_i[QREL_THREAD_W-1:0]} < (QREL_THREAD_W + 1)'(NUM_THREADS));
    qrel_thread_d = qrel_valid_d ? apb_pwdata_i[THREAD_W-1:0] : qrel_thread_q;

    if (write && sel_q[SEL_CTRL] && apb_pstrb_i[0]) begin
      dispatch_en_d = apb_pwdata_i[0];
    end
    if (write && sel_q[SEL_STARVE]) begin
      starve_d = STARVE_W'(merge_bytes(WORD_W'(starve_q), apb_pwdata_i, apb_pstrb_i));
    end
    if (write && sel_q[SEL_WDOG]) begin
      wdog_d = WDOG_W'(merge_bytes(WORD_W'(wdog_q), apb_pwdata_i, apb_pstrb_i));
    end
    if (write && sel_q[SEL_IRQ_ENABLE]) begin
      irq_enable_d = IRQ_W'(merge_bytes(WORD_W'(irq_enable_q), apb_pwdata_i, apb_pstrb_i));
    end
  end

  // Interrupt status, a new event wins over a clear in the same cycle
  always_comb begin
    logic [IRQ_W-1:0] clear;
    clear = '0;
    if (write && sel_q[SEL_IRQ_STATUS]) begin
      clear = IRQ_W'(apb_pwdata_i & strobe_mask(apb_pstrb_i));
    end
    for (int k = 0; k < ERR_KINDS; k++) begin
      irq_set_d[k] = err_count_i[k] != '0;
    end
    irq_set_d[IRQ_OVERFLOW] = log_overflow_i && !overflow_seen_q;
    irq_status_d = (irq_status_q & ~clear) | irq_set_q;
  end

  // Error log control
  //
  // The pop is registered to keep the enable of the access phase off the log's write path.
  // The log leaves the popped entry out of its head and count in the cycle of the pop, and
  // the next transfer takes its read data no earlier than that cycle.
  assign log_pop_d = write && sel_q[SEL_LOG_POP];
  assign log_overflow_clear_o = write && sel_q[SEL_LOG_STATUS] && apb_pstrb_i[LOG_OVERFLOW_BIT/8]
      && apb_pwdata_i[LOG_OVERFLOW_BIT];

  // Counter increments
  always_comb begin
    for (int s = 0; s < CNT_SLOTS; s++) begin
      inc_d[s] = '0;
    end
    inc_d[SLOT_DISPATCH+0] = INC_W'(dispatch_count_valid_i && (dispatch_count_class_i == CLASS_DATA));
    inc_d[SLOT_DISPATCH+1] = INC_W'(dispatch_count_valid_i && (dispatch_count_class_i == CLASS_CTRL));
    inc_d[SLOT_DISPATCH+2] = INC_W'(dispatch_count_valid_i
                                    && (dispatch_count_class_i == CLASS_TIMER));
    for (int k = 0; k < REC_STATUS_KINDS; k++) begin
      inc_d[SLOT_REC+k] = INC_W'(rec_count_i[k]);
    end
    inc_d[SLOT_RETAG]        = INC_W'(retag_count_i);
    inc_d[SLOT_SEM_GRANT]    = INC_W'(grant_count_i);
    inc_d[SLOT_AUTO_RELEASE] = INC_W'(auto_release_count_i);
    for (int k = 0; k < ERR_KINDS; k++) begin
      inc_d[SLOT_ERR+k] = err_count_i[k];
    end
  end

  // Counter updates
  //
  // The increment is built per byte from the flops alone. The low byte adds the event count and
  // every upper byte either holds or takes its own value plus one, chosen by the low byte's carry
  // and the all-ones flags of the bytes between. This keeps a 32-bit carry chain out of the cycle.
  // A write is chosen last and drops the increment, so bytes it does not strobe keep their old
  // value.
  always_comb begin
    for (int s = 0; s < CNT_SLOTS; s++) begin
      count_low[s]      = {1'b0, count_q[s][7:0]} + 9'(inc_q[s]);
      count_carry[s][1] = count_low[s][8];
      for (int b = 2; b < STRB_W; b++) begin
        count_carry[s][b] = count_carry[s][b-1] && (&count_q[s][8*(b-1)+:8]);
      end

      count_d[s][7:0] = count_low[s][7:0];
      for (int b = 1; b < STRB_W; b++) begin
        count_d[s][8*b+:8] = count_carry[s][b] ? count_q[s][8*b+:8] + 8'd1 : count_q[s][8*b+:8];
      end

      if (counter_write_q[s]) begin
        count_d[s] = merge_bytes(count_q[s], apb_pwdata_i, apb_pstrb_i);
      end
    end
  end

  // State
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q         <= 1'b0;
      write_q         <= 1'b0;
      rdata_q         <= '0;
      slverr_q        <= 1'b0;
      dispatch_en_q   <= RESET_DISPATCH_EN;
      starve_q        <= RESET_STARVE_LIMIT;
      wdog_q          <= RESET_WDOG_LIMIT;
      irq_status_q    <= '0;
      irq_enable_q    <= '0;
      irq_set_q       <= '0;
      irq_q           <= 1'b0;
      overflow_seen_q <= 1'b0;
      qrel_valid_q    <= 1'b0;
      qrel_thread_q   <= '0;
      sel_q           <= '0;
      thread_sel_q    <= '0;
      counter_write_q <= '0;
      log_pop_q       <= 1'b0;
    end else begin
      ready_q         <= ready_d;
      write_q         <= capture && apb_pwrite_i;
      rdata_q         <= rdata_d;
      slverr_q        <= slverr_d;
      dispatch_en_q   <= dispatch_en_d;
      starve_q        <= starve_d;
      wdog_q          <= wdog_d;
      irq_status_q    <= irq_status_d;
      irq_enable_q    <= irq_enable_d;
      irq_set_q       <= irq_set_d;
      irq_q           <= |(irq_status_d & irq_enable_d);
      overflow_seen_q <= log_overflow_i;
      qrel_valid_q    <= qrel_valid_d;
      qrel_thread_q   <= qrel_thread_d;
      sel_q           <= capture ? sel_d : '0;
      thread_sel_q    <= capture ? thread_sel_d : '0;
      counter_write_q <= (capture && apb_pwrite_i) ? counter_sel_d : '0;
      log_pop_q       <= log_pop_d;
    end
  end

  // The thread registers hold whole words of at most 256 threads
  if (NUM_THREADS % WORD_W != 0 || THREAD_WORDS > WORD_SLOTS) begin : gen_size_check
    $error("thread count must be a multiple of %0d and at most %0d", WORD_W, WORD_W * WORD_SLOTS);
  end

  // Thread enable and quarantine words, the ones past the build's threads read as zero
  for (genvar w = 0; w < WORD_SLOTS; w++) begin : gen_thread_word
    if (w < THREAD_WORDS) begin : gen_live
      assign thread_en_word[w] = thread_en_q[w];
      assign quar_word[w]      = quar_mask_i[WORD_W*w+:WORD_W];
    end else begin : gen_absent
      assign thread_en_word[w] = '0;
      assign quar_word[w]      = '0;
    end
  end

  for (genvar w = 0; w < THREAD_WORDS; w++) begin : gen_thread_en
    always_comb begin
      thread_en_d[w] = thread_en_q[w];
      if (write && thread_sel_q[w]) begin
        thread_en_d[w] = merge_bytes(thread_en_q[w], apb_pwdata_i, apb_pstrb_i);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        thread_en_q[w] <= RESET_THREAD_EN;
      end else begin
        thread_en_q[w] <= thread_en_d[w];
      end
    end
    assign thread_enable_o[WORD_W*w+:WORD_W] = thread_en_q[w];
  end

  for (genvar s = 0; s < CNT_SLOTS; s++) begin : gen_counter
    if (SLOT_USED[s]) begin : gen_used
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          inc_q[s]   <= '0;
          count_q[s] <= '0;
        end else begin
          inc_q[s]   <= inc_d[s];
          count_q[s] <= count_d[s];
        end
      end
    end else begin : gen_unused
      assign inc_q[s]   = '0;
      assign count_q[s] = '0;
    end
  end

  // Outputs
  assign apb_pready_o      = ready_q;
  assign apb_prdata_o      = rdata_q;
  assign apb_pslverr_o     = ready_q && slverr_q;
  assign dispatch_enable_o = dispatch_en_q;
  assign starve_limit_o    = starve_q;
  assign wdog_limit_o      = wdog_q;
  assign qrel_valid_o      = qrel_valid_q;
  assign qrel_thread_o     = qrel_thread_q;
  assign log_pop_o         = log_pop_q;
  assign irq_o             = irq_q;

  // Assertions
  `ADC_ASSERT(a_apb_setup_first, (apb_psel_i && apb_penable_i) |-> $past(apb_psel_i))
  `ADC_ASSERT(a_apb_access_hold, (apb_psel_i && !apb_penable_i) |=> (apb_psel_i && apb_penable_i))
  `ADC_ASSERT(a_apb_addr_stable, (apb_psel_i && apb_penable_i) |-> $stable({apb_paddr_i,
                                                                            apb_pwrite_i}))
  `ADC_NEVER(a_ready_outside_access, apb_pready_o && !(apb_psel_i && apb_penable_i))
  `ADC_NEVER(a_write_outside_access, write && !(apb_psel_i && apb_penable_i && apb_pwrite_i))
  `ADC_ASSERT(a_decode_held, ready_q |-> sel_q == sel_d)
  `ADC_ASSERT(
      a_slot_held,
      ready_q |-> thread_sel_q == thread_sel_d && counter_write_q == (write_q ? counter_sel_d : '0))
  `ADC_NEVER(a_counter_write_alone, (counter_write_q != '0) && !write)
  `ADC_ASSERT(a_pop_next_cycle, log_pop_d |=> log_pop_o && !log_pop_d)
  `ADC_NEVER(a_pop_with_capture, log_pop_d && capture)
  `ADC_KNOWN(a_prdata_known, apb_pready_o, {apb_prdata_o, apb_pslverr_o})
  `ADC_ASSERT(a_irq_level, irq_o == |(irq_status_q & irq_enable_q))
  `ADC_ASSERT(a_qrel_in_build, qrel_valid_q |-> (32'(qrel_thread_q) < NUM_THREADS))

  `ADC_COVER(c_write_with_increment, counter_write_q != '0 && (inc_q[slot_index] != '0))
  `ADC_COVER(c_counter_carry_out, count_carry[SLOT_DISPATCH][STRB_W-1])
  `ADC_COVER(c_clear_with_set, write && sel_q[SEL_IRQ_STATUS] && (irq_set_q != '0))
  `ADC_COVER(c_read_after_pop, log_pop_o && capture)
  `ADC_COVER(c_slverr, apb_pslverr_o)

endmodule
