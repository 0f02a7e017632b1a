// Test knobs, shared by every agent and checker

class adc_tb_cfg;
  build_e build = BUILD_INGRESS;
  int unsigned packets = 1000;

  // Descriptor source
  int unsigned data_weight = 80;
  int unsigned ctrl_weight = 10;
  int unsigned timer_weight = 10;
  int unsigned source_valid_pct = 100;
  int unsigned domain_lo = 0;
  int unsigned domain_hi = NUM_DOMAINS - 1;
  int unsigned hot_domain = 0;
  int unsigned hot_pct = 0;
  bit auto_source = 1;

  // Core cluster
  bit auto_cluster = 1;
  int unsigned dsp_ready_pct = 100;
  int unsigned run_min = 4;
  int unsigned run_max = 64;
  int unsigned cmp_idle_pct = 0;
  int unsigned drop_pct = 10;
  int unsigned copies_pct = 20;
  int unsigned retag_pct = 10;
  int unsigned retag_domain_lo = 0;
  int unsigned retag_domain_hi = NUM_DOMAINS - 1;
  int unsigned rewrite_pct = 30;
  int unsigned malformed_pct = 0;
  int unsigned junk_field_pct = 0;
  int unsigned hang_pct = 0;
  int unsigned hang_forever_pct = 30;
  int unsigned late_delay_max = 200;

  // Semaphores
  int unsigned sem_pct = 0;
  int unsigned sem_ordered_pct = 50;
  int unsigned sem_skip_pct = 50;
  int unsigned sem_count = NUM_SEMS;
  int unsigned sem_hold_max = 8;
  int unsigned sem_second_pct = 20;
  int unsigned sem_keep_pct = 0;
  int unsigned sem_idle_pct = 0;
  int unsigned gnt_ready_pct = 100;

  // Bad completions
  int unsigned duplicate_pct = 0;
  int unsigned unknown_pct = 0;
  int unsigned stale_pct = 0;
  int unsigned wrong_port_pct = 0;

  // Queue manager
  int unsigned tready_pct = 100;

  // Watchdog as the model sees it
  int unsigned wdog_limit = 32'h10000;

  // Software release of threads that hang for good
  bit auto_quar_release = 1;
  int unsigned quar_release_delay_max = 64;

  // Error log read during the test and compared with the model
  bit check_log = 1;

  // Progress watchdog of the testbench
  int unsigned stall_limit = 20000;
  int unsigned max_errors = 10;

  function int unsigned num_queues();
    return build_queues(build);
  endfunction

  function int unsigned max_copies();
    return build_copies(build);
  endfunction
endclass
