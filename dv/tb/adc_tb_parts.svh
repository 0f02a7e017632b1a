// Top-level tests split into parts, one simulation image per part

// Every test task, and every register check inside it, is inlined by Verilator into the
// one coroutine of the initial block, which the C++ compiler then takes many minutes over.
// An image built with ADC_TB_PART_<name> holds only the tests of that part and answers
// any other test name with a failure. Without a part define every test is compiled.
task automatic run_part();
  bit found;
  found = 1;
`ifdef ADC_TB_PART_main
  case (test_name)
    "smoke": test_smoke();
    "random": test_random();
    "one_domain_256": test_one_domain();
    "link_release_race": test_link_release();
    "chains": test_chains();
    "copies": test_copies();
    "malformed": test_malformed();
    "backpressure": test_backpressure();
    "throughput": throughput_run(0);
    "throughput_retag": throughput_run(1);
    "latency": test_latency();
    "sem_turn_link": test_sem_turn_link();
    "reset_every_port": test_reset_every_port();
    default: found = 0;
  endcase
`elsif ADC_TB_PART_errors
  case (test_name)
    "expire_vs_completion": test_expire_vs_completion();
    "expiry_latency": test_expiry_latency();
    "hang_random": test_hang_random();
    "bad_completions": test_bad_completions();
    "quar_late_backpressure": quarantine_held(0);
    "quar_sw_release": quarantine_held(1);
    "murphi_c2_late_after_release": quarantine_held(2);
    "wdog_limit_lower": test_wdog_limit_lower();
    "expiry_storm": test_expiry_storm();
    "parity_domain": test_parity_domain();
    "parity_head": test_parity_head();
    "parity_context": test_parity_context();
    "parity_sem": test_parity_sem();
    "parity_seq": test_parity_seq();
    "tail_error": test_tail_error();
    "flush_empty": test_flush_empty();
    "regs": test_regs();
    "stamp_guard": test_stamp_guard();
    "sem_four_ends": test_sem_four_ends();
    "errlog_full": test_errlog_full();
    "pair_record_parity": test_pair_record_parity();
    "errlog_mix": test_errlog_mix();
    "flush_release_window": test_flush_release_window();
    "flush_completion_window": test_flush_completion_window();
    default: found = 0;
  endcase
`elsif ADC_TB_PART_regs
  case (test_name)
    "apb_regs": test_apb_regs();
    "reg_races": test_reg_races();
    "errlog_pops": test_errlog_pops();
    "errlog_pop_race": test_errlog_pop_race();
    "apb_setup_hold": test_apb_setup_hold();
    default: found = 0;
  endcase
`elsif ADC_TB_PART_sems
  case (test_name)
    "murphi_c1_double_request": test_murphi_c1();
    "sem_ordered": test_sem_ordered(0);
    "sem_ordered_reuse": test_sem_ordered(1);
    "sem_ordered_multi": test_sem_ordered_multi();
    "sem_protocol": test_sem_protocol();
    "sem_after_expiry": test_sem_after_expiry();
    "sem_timeout_holding": test_sem_timeout_holding();
    "retag_flow_busy": test_retag_flow_busy();
    "retag_hold": test_retag_hold();
    "chain_limit": test_chain_limit();
    "murphi_v4_turn_handover": test_murphi_v4();
    "murphi_v5_stale_request": test_murphi_v5();
    "sem_latency": test_sem_latency();
    "sem_ordered_mix": test_sem_ordered_mix();
    "sem_unordered_mix": test_sem_unordered_mix();
    "sem_ends": test_sem_ends();
    "grant_end_sweep": test_grant_end_sweep();
    "grant_end_reuse": test_grant_end_reuse();
    default: found = 0;
  endcase
`elsif ADC_TB_PART_stress
  case (test_name)
    "reset_traffic": test_reset_traffic();
    "long": test_long();
    "torture": test_torture();
    "starvation": test_starvation();
    "load_balance": test_load_balance();
    "murphi_c3_blocked_head": test_murphi_c3();
    "murphi_v2_retag_tail_link": test_murphi_v2();
    "murphi_v6_retag_expired_head": test_murphi_v6();
    "murphi_v8_retag_hold_expiry": test_murphi_v8();
    default: found = 0;
  endcase
`elsif ADC_TB_PART_release
  run_release_test(found);
`elsif ADC_TB_PART_bound
  run_bound_test(found);
`elsif ADC_TB_PART_ports
  run_ports_test(found);
  if (!found) run_second_test(found);
`elsif ADC_TB_PART_retag
  run_retag_test(found);
`else
  run_test();
`endif
  if (!found) finish_test($sformatf("test %s is not compiled into this image", test_name));
endtask
