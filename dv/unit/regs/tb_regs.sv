// Unit testbench of the register block

// The model keeps its state in blocking assignments on purpose.
// Testbench variables start from their declared values and are then driven by processes.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
module tb_regs;
  import adc_pkg::*;

`ifdef ADC_EGRESS
  parameter bit EGRESS = 1'b1;
`else
  parameter bit EGRESS = 1'b0;
`endif
  parameter int unsigned SEED = 32'h5eed_0a9b;

  `include "adc_regs_offsets.svh"

  localparam build_e BUILD = EGRESS ? BUILD_EGRESS : BUILD_INGRESS;
  // Delays are whole time units so that the bench runs under any time scale
  localparam int unsigned HALF_PERIOD = 4;
  localparam int unsigned DRIVE = HALF_PERIOD / 2;
  localparam int unsigned IDX_CTRL = 0;
  localparam int unsigned IDX_STARVE = 4;
  localparam int unsigned IDX_WDOG = 5;
  localparam int unsigned IDX_QREL = 6;
  localparam int unsigned IDX_IRQ_STATUS = 8;
  localparam int unsigned IDX_IRQ_ENABLE = 9;
  localparam int unsigned IDX_LOG_POP = 11;
  localparam int unsigned IDX_LOG_STATUS = 12;
  localparam int unsigned IDX_THREAD_EN = REG_SINGLES;
  localparam int unsigned IDX_COUNTERS = REG_SINGLES + 2 * REG_THREAD_WORDS;

  // Tests
  typedef enum logic [3:0] {
    T_PREADY_RESET,
    T_FIRST_CYCLE,
    T_RESET_VALUES,
    T_ZERO_WAIT,
    T_RW,
    T_RO,
    T_WO,
    T_W1C,
    T_IRQ,
    T_PSLVERR,
    T_COUNTERS,
    T_COUNTER_WRITE,
    T_COUNTER_CARRY,
    T_OUTPUTS,
    T_MID_RESET,
    T_COUNT
  } test_e;

  string test_name[T_COUNT] = '{
      "pready_reset",
      "first_cycle",
      "reset_values",
      "zero_wait",
      "rw_access",
      "ro_access",
      "wo_access",
      "w1c",
      "irq",
      "pslverr",
      "counters",
      "counter_write",
      "counter_carry",
      "outputs",
      "mid_reset"
  };
  int unsigned test_checks[T_COUNT];
  int unsigned test_errors[T_COUNT];
  test_e current_test = T_RESET_VALUES;

  function automatic void check(test_e test, bit ok, string what);
    test_checks[test]++;
    if (!ok) begin
      test_errors[test]++;
      if (test_errors[test] <= 10) begin
        $display("tb_regs: ERROR %s at %0t: %s", test_name[test], $time, what);
      end
    end
  endfunction

  // Random numbers, xorshift so that both simulators draw the same stream
  logic [31:0] rng_state = SEED;

  function automatic logic [31:0] rand32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rand32() % 100) < percent;
  endfunction

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [APB_DATA_W/8-1:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic pready;
  logic [APB_DATA_W-1:0] prdata;
  logic pslverr;
  logic dispatch_enable;
  thread_mask_t thread_enable;
  logic [STARVE_W-1:0] starve_limit;
  logic [WDOG_W-1:0] wdog_limit;
  logic qrel_valid;
  thread_t qrel_thread;
  logic init_done = 1'b0;
  logic [THREAD_W:0] inflight_count = '0;
  logic [THREAD_W:0] free_count = 9'd256;
  logic [THREAD_W:0] quar_count = '0;
  thread_mask_t quar_mask = '0;
  logic log_valid = 1'b0;
  err_log_t log_entry = '0;
  logic log_pop;
  logic [5:0] log_count = '0;
  logic log_overflow = 1'b0;
  logic log_overflow_clear;
  logic dispatch_count_valid = 1'b0;
  class_e dispatch_count_class = CLASS_DATA;
  logic [1:0] rec_count[REC_STATUS_KINDS];
  logic retag_count = 1'b0;
  logic grant_count = 1'b0;
  logic auto_release_count = 1'b0;
  logic [2:0] err_count[ERR_KINDS];
  logic irq;

  always #(HALF_PERIOD) clk = ~clk;

  adc_regs #(
      .BUILD(BUILD)
  ) u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .apb_psel_i            (psel),
      .apb_penable_i         (penable),
      .apb_pwrite_i          (pwrite),
      .apb_paddr_i           (paddr),
      .apb_pwdata_i          (pwdata),
      .apb_pstrb_i           (pstrb),
      .apb_pprot_i           (pprot),
      .apb_pready_o          (pready),
      .apb_prdata_o          (prdata),
      .apb_pslverr_o         (pslverr),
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
      .irq_o                 (irq)
  );

  // Register table
  typedef logic [$clog2(REG_COUNT)-1:0] reg_index_t;
  reg_entry_t regs[REG_COUNT];

  function automatic int find_entry(logic [APB_ADDR_W-1:0] addr);
    for (int i = 0; i < REG_COUNT; i++) begin
      if (regs[i].offset == addr) return i;
    end
    return -1;
  endfunction

  function automatic logic [31:0] merge_bytes(logic [31:0] old_value, logic [31:0] new_value,
                                              logic [3:0] strobe);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  // Input stimulus, changed on the falling edge
  int unsigned event_percent = 0;
  int unsigned live_percent = 0;
  int unsigned forced_rec_enqueue = 0;

  initial begin
    for (int k = 0; k < REC_STATUS_KINDS; k++) rec_count[k] = '0;
    for (int k = 0; k < ERR_KINDS; k++) err_count[k] = '0;
  end

  always @(negedge clk) begin
    dispatch_count_valid <= chance(event_percent);
    dispatch_count_class <= class_e'(rand32() % 3);
    for (int k = 0; k < REC_STATUS_KINDS; k++) begin
      rec_count[k] <= chance(event_percent) ? 2'(1 + rand32() % 2) : 2'd0;
    end
    if (forced_rec_enqueue != 0) rec_count[0] <= 2'(forced_rec_enqueue);
    retag_count <= chance(event_percent);
    grant_count <= chance(event_percent);
    auto_release_count <= chance(event_percent);
    for (int k = 0; k < ERR_KINDS; k++) begin
      err_count[k] <= chance(event_percent / 2) ? 3'(1 + rand32() % 6) : 3'd0;
    end
    if (chance(live_percent)) begin
      init_done <= rand32() [0];
      inflight_count <= 9'(rand32() % 257);
      free_count <= 9'(rand32() % 257);
      quar_count <= 9'(rand32() % 257);
      quar_mask <= {rand32(), rand32(), rand32(), rand32(), rand32(), rand32(), rand32(), rand32()};
      log_valid <= rand32() [0];
      log_entry <= rand32() & 32'hf0ff_ffff;
      log_count <= 6'(rand32() % 33);
      log_overflow <= chance(30);
    end
  end

  // Reference model of the register block
  logic [31:0] model_value[REG_COUNT];
  int unsigned model_inc[REG_COUNT];
  logic [16:0] model_irq_set;
  bit model_overflow_seen;
  bit model_ready;
  bit model_qrel_valid;
  bit model_log_pop;
  logic [7:0] model_qrel_thread;
  logic [31:0] expect_rdata;
  bit expect_err;
  int unsigned collisions = 0;
  int unsigned clear_collisions = 0;

  function automatic void model_reset();
    for (int i = 0; i < REG_COUNT; i++) begin
      model_value[i] = regs[i].reset;
      model_inc[i]   = 0;
    end
    model_irq_set = '0;
    model_overflow_seen = 1'b0;
    model_ready = 1'b0;
    model_qrel_valid = 1'b0;
    model_log_pop = 1'b0;
  endfunction

  function automatic logic [31:0] model_read(reg_index_t index);
    reg_entry_t entry;
    entry = regs[index];
    case (entry.kind)
      KIND_RW, KIND_COUNTER, KIND_W1C: return model_value[index];
      KIND_WO: return '0;
      default: begin
        if (entry.offset == OFF_STATUS) return 32'(init_done);
        if (entry.offset == OFF_THREADS) return (32'(free_count) << 16) | 32'(inflight_count);
        if (entry.offset == OFF_QUAR_COUNT) return 32'(quar_count);
        if (entry.offset == OFF_BUILD) return entry.reset;
        if (entry.offset == OFF_ERRLOG_DATA) return log_valid ? 32'(log_entry) : '0;
        if (entry.offset == OFF_ERRLOG_STATUS) begin
          return (32'(log_overflow) << ERRLOG_OVERFLOW) | 32'(log_count);
        end
        return quar_mask[32*((entry.offset-OFF_QUAR_STATUS)/4)+:32];
      end
    endcase
  endfunction

  function automatic int unsigned counter_events(int unsigned slot);
    if (slot < 3) return (dispatch_count_valid && (int'(dispatch_count_class) == slot)) ? 1 : 0;
    if (slot < 3 + REG_REC_KINDS) return int'(rec_count[slot-3]);
    if (slot == 3 + REG_REC_KINDS) return int'(retag_count);
    if (slot == 4 + REG_REC_KINDS) return int'(grant_count);
    if (slot == 5 + REG_REC_KINDS) return int'(auto_release_count);
    return int'(err_count[slot-6-REG_REC_KINDS]);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      check(T_PREADY_RESET, !pready, "pready high in reset");
      check(T_PREADY_RESET, !qrel_valid && !irq, "pulse or interrupt in reset");
      model_reset();
    end else begin
      bit complete;
      bit write;
      int index;
      logic [16:0] clear;

      complete = psel && penable && model_ready;
      index = (paddr[1:0] == 2'b00) ? find_entry(paddr) : -1;
      write = complete && pwrite && (index >= 0);

      // Response of the access ending in this cycle
      check(current_test, pready == model_ready, $sformatf(
            "pready %0b, expected %0b", pready, model_ready));
      if (complete) begin
        check(current_test, pslverr == expect_err, $sformatf(
              "pslverr %0b at %h, expected %0b", pslverr, paddr, expect_err));
        if (!pwrite) begin
          check(current_test, prdata == expect_rdata, $sformatf(
                "read %h at %h, expected %h", prdata, paddr, expect_rdata));
        end
      end

      // Outputs
      check(T_OUTPUTS, dispatch_enable == model_value[IDX_CTRL][0], "dispatch enable");
      check(T_OUTPUTS, 32'(starve_limit) == model_value[IDX_STARVE], "starve limit");
      check(T_OUTPUTS, 32'(wdog_limit) == model_value[IDX_WDOG], "watchdog limit");
      for (int w = 0; w < REG_THREAD_WORDS; w++) begin
        check(T_OUTPUTS, thread_enable[32*w+:32] == model_value[IDX_THREAD_EN+w], $sformatf(
              "thread enable word %0d", w));
      end
      check(T_WO, qrel_valid == model_qrel_valid, "quarantine release pulse");
      if (model_qrel_valid) begin
        check(T_WO, qrel_thread == model_qrel_thread, "quarantine release thread");
      end
      // A pop reaches the log one cycle after its access
      check(T_WO, log_pop == model_log_pop, "log pop pulse");
      model_log_pop = write && (index == IDX_LOG_POP);
      check(T_W1C,
            log_overflow_clear == (write && (index == IDX_LOG_STATUS) && pstrb[1]
                                          && pwdata[ERRLOG_OVERFLOW]),
            "overflow clear pulse");
      check(T_IRQ, irq == |(model_value[IDX_IRQ_STATUS] & model_value[IDX_IRQ_ENABLE]), $sformatf(
            "irq %0b with status %h enable %h",
            irq,
            model_value[IDX_IRQ_STATUS],
            model_value[IDX_IRQ_ENABLE]
            ));

      // Read data is taken when the access is first seen
      if (psel && !model_ready) begin
        expect_err   = (index < 0);
        expect_rdata = (pwrite || index < 0) ? '0 : model_read(reg_index_t'(index));
      end
      model_ready = psel && !model_ready;

      // Register updates
      model_qrel_valid = write && (index == IDX_QREL) && (int'(pwdata[7:0]) < NUM_THREADS);
      if (model_qrel_valid) model_qrel_thread = pwdata[7:0];
      for (int i = 0; i < REG_COUNT; i++) begin
        case (regs[i].kind)
          KIND_RW: begin
            if (write && index == i) begin
              model_value[i] = merge_bytes(model_value[i], pwdata, pstrb) & regs[i].mask;
            end
          end
          KIND_COUNTER: begin
            if (write && index == i) begin
              if (model_inc[i] != 0) collisions++;
              model_value[i] = merge_bytes(model_value[i], pwdata, pstrb);
            end else begin
              model_value[i] = model_value[i] + model_inc[i];
            end
            model_inc[i] = counter_events(i - IDX_COUNTERS);
          end
          KIND_W1C: begin
            clear = '0;
            if (write && index == i) clear = 17'(pwdata & merge_bytes('0, '1, pstrb));
            if ((clear & model_irq_set) != '0) clear_collisions++;
            model_value[i] = {15'b0, (model_value[i][16:0] & ~clear) | model_irq_set};
            for (int k = 0; k < ERR_KINDS; k++) model_irq_set[k] = (err_count[k] != '0);
            model_irq_set[IRQ_LOG_OVERFLOW] = log_overflow && !model_overflow_seen;
            model_overflow_seen = log_overflow;
          end
          default: ;
        endcase
      end
    end
  end

  // Bus master, every call starts a quarter period after a rising edge
  int unsigned last_waits;
  logic [31:0] last_rdata;
  logic last_err;

  task automatic apb_access(bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] data,
                            logic [3:0] strobe);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strobe : '0;
    pprot = 3'(rand32());
    @(posedge clk);
    #(DRIVE);
    penable = 1'b1;
    last_waits = 0;
    @(posedge clk);
    while (!pready) begin
      last_waits++;
      @(posedge clk);
    end
    last_rdata = prdata;
    last_err   = pslverr;
    #(DRIVE);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic reg_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data,
                           logic [3:0] strobe = 4'hf);
    apb_access(1'b1, addr, data, strobe);
    if (rst_n) check(T_ZERO_WAIT, last_waits == 0, $sformatf("%0d wait states", last_waits));
  endtask

  task automatic reg_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data, output logic err);
    apb_access(1'b0, addr, '0, '0);
    if (rst_n) check(T_ZERO_WAIT, last_waits == 0, $sformatf("%0d wait states", last_waits));
    data = last_rdata;
    err  = last_err;
  endtask

  task automatic run_cycles(int unsigned count);
    repeat (count) @(posedge clk);
    #(DRIVE);
  endtask

  task automatic read_all();
    for (int i = 0; i < REG_COUNT; i++) apb_access(1'b0, regs[i].offset, '0, '0);
  endtask

  // Test sequence
  initial begin
    int unsigned seed;
    logic [31:0] data;
    logic [31:0] value;
    logic err;
    int unsigned passed;
    int unsigned failed;
    int index;

    for (int i = 0; i < REG_COUNT; i++) regs[i] = reg_entry(i, EGRESS);
    // A seed given as +SEED=n replaces the default one
    if ($value$plusargs("SEED=%d", seed) && (seed != 0)) rng_state = seed;
    $display("tb_regs: build %s, seed %0d", EGRESS ? "egress" : "ingress", rng_state);

    // Reset with an access waiting in its access phase
    #(DRIVE);
    rst_n = 1'b0;
    current_test = T_FIRST_CYCLE;
    fork
      apb_access(1'b0, OFF_WDOG_LIMIT, '0, '0);
    join_none
    run_cycles(6);
    rst_n = 1'b1;
    wait (!psel);
    data = last_rdata;
    err  = last_err;
    check(T_FIRST_CYCLE, (data == RESET_WDOG_LIMIT) && !err && (last_waits != 0), $sformatf(
          "access held over reset read %h after %0d waits", data, last_waits));

    // Reset values, printed for comparison with the software header
    current_test = T_RESET_VALUES;
    #(DRIVE);
    rst_n = 1'b0;
    run_cycles(3);
    rst_n = 1'b1;
    reg_write(OFF_STARVE_LIMIT, 32'h0000_0042);
    check(T_FIRST_CYCLE, last_waits == 0, "write in the first cycle after reset waited");
    reg_read(OFF_STARVE_LIMIT, data, err);
    check(T_FIRST_CYCLE, data == 32'h42, $sformatf("first write after reset read back %h", data));
    rst_n = 1'b0;
    run_cycles(3);
    rst_n = 1'b1;
    for (int i = 0; i < REG_COUNT; i++) begin
      reg_read(regs[i].offset, data, err);
      check(T_RESET_VALUES, !err, $sformatf("%s returned an error", regs[i].name));
      if (regs[i].has_reset) begin
        check(T_RESET_VALUES, data == regs[i].reset, $sformatf(
              "%s reset %h, expected %h", regs[i].name, data, regs[i].reset));
        $display("reg %s 0x%h 0x%h", regs[i].name, regs[i].offset, data);
      end else begin
        $display("reg %s 0x%h -", regs[i].name, regs[i].offset);
      end
    end

    // Read-write registers with byte strobes
    current_test = T_RW;
    for (int pass = 0; pass < 20; pass++) begin
      for (int i = 0; i < REG_COUNT; i++) begin
        if (regs[i].kind == KIND_RW) begin
          reg_write(regs[i].offset, rand32(), (pass < 4) ? 4'hf : 4'(rand32()));
          reg_read(regs[i].offset, data, err);
        end
      end
    end
    for (int i = 0; i < REG_COUNT; i++) begin
      if (regs[i].kind == KIND_RW) reg_write(regs[i].offset, regs[i].reset);
    end

    // Read-only registers ignore writes and follow their inputs
    current_test = T_RO;
    live_percent = 30;
    for (int pass = 0; pass < 20; pass++) begin
      for (int i = 0; i < REG_COUNT; i++) begin
        if (regs[i].kind == KIND_RO) begin
          reg_write(regs[i].offset, rand32());
          reg_read(regs[i].offset, data, err);
        end
      end
    end
    live_percent = 0;

    // Write-only registers read zero and pulse
    current_test = T_WO;
    for (int pass = 0; pass < 40; pass++) begin
      log_valid = pass[0];
      reg_write(OFF_QUAR_RELEASE, rand32());
      reg_read(OFF_QUAR_RELEASE, data, err);
      reg_write(OFF_ERRLOG_POP, rand32());
      reg_read(OFF_ERRLOG_POP, data, err);
    end

    // Interrupt status, set by events and cleared by writing ones
    current_test  = T_W1C;
    event_percent = 5;
    live_percent  = 10;
    for (int pass = 0; pass < 400; pass++) begin
      reg_read(OFF_IRQ_STATUS, data, err);
      reg_write(OFF_IRQ_STATUS, (pass < 200) ? data : rand32(), 4'(rand32()));
      reg_write(OFF_ERRLOG_STATUS, rand32(), 4'(rand32()));
    end
    check(T_W1C, clear_collisions != 0, "no clear met a new event");

    // Interrupt line
    current_test = T_IRQ;
    for (int pass = 0; pass < 200; pass++) begin
      reg_write(OFF_IRQ_ENABLE, (pass % 4 == 0) ? 32'h0 : rand32());
      run_cycles(rand32() % 4);
      reg_write(OFF_IRQ_STATUS, rand32());
    end
    event_percent = 0;
    live_percent  = 0;
    run_cycles(3);
    reg_write(OFF_IRQ_STATUS, '1);
    reg_write(OFF_IRQ_ENABLE, '1);
    check(T_IRQ, !irq, "interrupt line stuck after clearing every status bit");

    // Slave errors on every unmapped word and on misaligned addresses
    current_test = T_PSLVERR;
    for (int word = 0; word < (1 << (APB_ADDR_W - 2)); word++) begin
      logic [APB_ADDR_W-1:0] addr;
      addr  = APB_ADDR_W'(word * 4);
      index = find_entry(addr);
      if (index < 0) begin
        reg_write(addr, rand32());
        check(T_PSLVERR, last_err, $sformatf("unmapped write to %h gave no error", addr));
        reg_read(addr, data, err);
        check(T_PSLVERR, err && data == '0, $sformatf(
              "unmapped %h read %h error %0b", addr, data, err));
      end else begin
        reg_read(addr, data, err);
        check(T_PSLVERR, !err, $sformatf("mapped %h gave an error", addr));
      end
    end
    for (int pass = 0; pass < 16; pass++) begin
      logic [APB_ADDR_W-1:0] addr;
      addr = regs[rand32()%REG_COUNT].offset | APB_ADDR_W'(1 + rand32() % 3);
      reg_write(addr, rand32());
      reg_read(addr, data, err);
      check(T_PSLVERR, err, $sformatf("misaligned %h gave no error", addr));
    end
    read_all();

    // Counters under random events
    current_test  = T_COUNTERS;
    event_percent = 40;
    for (int pass = 0; pass < 30; pass++) begin
      read_all();
      run_cycles(rand32() % 50);
    end
    event_percent = 0;
    run_cycles(3);
    read_all();

    // Counter writes that land with an increment
    current_test = T_COUNTER_WRITE;
    event_percent = 50;
    forced_rec_enqueue = 1;
    for (int pass = 0; pass < 200; pass++) begin
      index = IDX_COUNTERS + int'(rand32() % REG_COUNTERS);
      if (pass % 2 == 0) index = IDX_COUNTERS + 3;
      reg_write(regs[index].offset, rand32(), (pass % 3 == 0) ? 4'(rand32()) : 4'hf);
      reg_read(regs[index].offset, data, err);
    end
    value = 32'hffff_fffe;
    reg_write(regs[IDX_COUNTERS+3].offset, value);
    run_cycles(4);
    reg_read(regs[IDX_COUNTERS+3].offset, data, err);
    check(T_COUNTER_WRITE, data < 32'h10, $sformatf("counter did not wrap, read %h", data));
    forced_rec_enqueue = 0;
    event_percent = 0;
    check(T_COUNTER_WRITE, collisions != 0, "no write met an increment");
    $display("tb_regs: %0d counter writes met an increment", collisions);

    // Carries out of every byte of every counter
    current_test  = T_COUNTER_CARRY;
    event_percent = 80;
    begin
      logic [31:0] carry_start[7] = '{
          32'h0000_00fc,
          32'h0000_fffc,
          32'h00ff_fffc,
          32'hffff_fffc,
          32'h00ff_00fc,
          32'hff00_fffc,
          32'h7fff_fffc
      };
      logic [3:1] carried;
      carried = '0;
      for (int i = 0; i < REG_COUNTERS; i++) begin
        foreach (carry_start[p]) begin
          reg_write(regs[IDX_COUNTERS+i].offset, carry_start[p]);
          repeat (10) begin
            reg_read(regs[IDX_COUNTERS+i].offset, data, err);
            for (int b = 1; b < 4; b++) begin
              if (data[8*b+:8] != carry_start[p][8*b+:8]) carried[b] = 1'b1;
            end
          end
        end
      end
      check(T_COUNTER_CARRY, carried == '1, $sformatf("carries seen into bytes %b", carried));
    end
    event_percent = 0;
    run_cycles(3);

    // Reset in the middle of traffic and of an access
    current_test  = T_MID_RESET;
    event_percent = 40;
    live_percent  = 10;
    for (int i = 0; i < REG_COUNT; i++) begin
      if (regs[i].kind == KIND_RW) reg_write(regs[i].offset, rand32());
    end
    run_cycles(100);
    fork
      apb_access(1'b1, OFF_CTRL, 32'h0, 4'hf);
    join_none
    run_cycles(1);
    rst_n = 1'b0;
    run_cycles(4);
    rst_n = 1'b1;
    wait (!psel);
    #(DRIVE);
    event_percent = 0;
    live_percent  = 0;
    run_cycles(3);
    for (int i = 0; i < REG_COUNT; i++) begin
      reg_read(regs[i].offset, data, err);
      if (regs[i].kind == KIND_RW && regs[i].offset != OFF_CTRL) begin
        check(T_MID_RESET, data == regs[i].reset, $sformatf(
              "%s read %h after reset", regs[i].name, data));
      end
    end
    check(T_MID_RESET, !dispatch_enable, "write held over reset was lost");

    // Results
    passed = 0;
    failed = 0;
    for (int t = 0; t < T_COUNT; t++) begin
      if (test_errors[t] != 0 || test_checks[t] == 0) begin
        failed++;
        $display("tb_regs: FAIL %s (%0d of %0d checks)", test_name[t], test_errors[t],
                 test_checks[t]);
      end else begin
        passed++;
      end
    end
    $display("tb_regs: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_regs: failed");
    $finish;
  end

endmodule
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */
