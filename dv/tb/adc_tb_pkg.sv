// Testbench classes: stimulus agents, reference model and checkers
package adc_tb_pkg;
  import adc_pkg::*;

  typedef longint cycle_t;

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_THREADS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_QUAR_COUNT = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_STARVE_LIMIT = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_WDOG_LIMIT = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_QUAR_RELEASE = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_ERRLOG_DATA = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_ERRLOG_POP = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_ERRLOG_STATUS = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_THREAD_EN = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_QUAR_STATUS = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DISPATCH = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_REC = 12'h110;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_RETAG = 12'h130;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_SEM_GRANT = 12'h134;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_SEM_AUTO_RELEASE = 12'h138;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_ERR = 12'h140;

  // Entries of the error log
  localparam int unsigned ERRLOG_DEPTH = 32;

  // Register words of THREAD_EN and QUAR_STATUS that hold threads
  localparam int unsigned THREAD_WORDS = (NUM_THREADS + 31) / 32;

  // Handles issued by the source carry bit 31 clear, and a thread that
  // rewrites the handle sets it, so the low 31 bits always name the packet.
  localparam logic [HANDLE_W-1:0] HANDLE_REWRITE = 32'h8000_0000;

  function automatic int unsigned packet_id(handle_t handle);
    return int'(handle & ~HANDLE_REWRITE);
  endfunction

  // Register value after a write with byte strobes
  function automatic logic [APB_DATA_W-1:0] strobe_merge(logic [APB_DATA_W-1:0] old, logic [APB_DATA_W-1:0] data,
                                                         logic [APB_DATA_W/8-1:0] strb);
    logic [APB_DATA_W-1:0] merged;
    merged = old;
    for (int b = 0; b < APB_DATA_W / 8; b++) if (strb[b]) merged[8*b+:8] = data[8*b+:8];
    return merged;
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99, 0) < percent);
  endfunction

  `include "adc_tb_cfg.svh"
  `include "adc_tb_model.svh"
  `include "adc_tb_bound.svh"
  `include "adc_tb_semchk.svh"
  `include "adc_tb_agents.svh"
  `include "adc_tb_env.svh"

endpackage
