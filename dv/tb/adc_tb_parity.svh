// Parity fault injection into the RAM simulation arrays
//
// The RAM wrapper keeps each entry in an array named mem with the parity bit on top, so
// flipping that bit makes the next read of the entry a parity error. The semaphore table
// is a flop array checked in every cycle, so one flipped bit fails in that same cycle.
// These paths are the only internal names the testbench uses.
`ifdef ADC_TB_NETLIST
// A netlist keeps no RAM arrays by these names, so injection is refused there and the parity
// tests fail rather than pass without a fault.
function automatic bit flip_domain_entry(int unsigned domain);
  return 0;
endfunction

function automatic bit flip_record_entry(thread_t thread);
  return 0;
endfunction

function automatic bit flip_context_entry(thread_t thread);
  return 0;
endfunction

function automatic bit flip_sem_entry(int unsigned sem);
  return 0;
endfunction
`else
`define ADC_TB_DOMAIN_BANK_MEM(bank) tb_top.u_dut.u_trk.u_dom.u_``bank``_ram.mem
`define ADC_TB_RECORD_MEM(port) tb_top.u_dut.u_trk.u_rec``port``_ram.mem
`define ADC_TB_CONTEXT_MEM tb_top.u_dut.u_trk.u_ctx_ram.mem
`define ADC_TB_SEM_TABLE tb_top.u_dut.u_sem.u_table.entry_q

// Flips the parity bit of one domain-table entry
function automatic bit flip_domain_entry(int unsigned domain);
  int unsigned top;
  if (domain % 2 == 0) begin
    top = $bits(`ADC_TB_DOMAIN_BANK_MEM(even)[0]) - 1;
    `ADC_TB_DOMAIN_BANK_MEM(even)[domain / 2][top] = !`ADC_TB_DOMAIN_BANK_MEM(even)[domain / 2][top];
  end else begin
    top = $bits(`ADC_TB_DOMAIN_BANK_MEM(odd)[0]) - 1;
    `ADC_TB_DOMAIN_BANK_MEM(odd)[domain / 2][top] = !`ADC_TB_DOMAIN_BANK_MEM(odd)[domain / 2][top];
  end
  return 1;
endfunction

// Flips the parity bit of the record of one thread
function automatic bit flip_record_entry(thread_t thread);
  int unsigned top;
  int unsigned index;
  index = thread % PORT_THREADS;
  if (thread[THREAD_W-1] == 1'b0) begin
    top = $bits(`ADC_TB_RECORD_MEM(0)[0]) - 1;
    `ADC_TB_RECORD_MEM(0)[index][top] = !`ADC_TB_RECORD_MEM(0)[index][top];
  end else begin
    top = $bits(`ADC_TB_RECORD_MEM(1)[0]) - 1;
    `ADC_TB_RECORD_MEM(1)[index][top] = !`ADC_TB_RECORD_MEM(1)[index][top];
  end
  return 1;
endfunction

// Flips the parity bit of the context entry of one thread
function automatic bit flip_context_entry(thread_t thread);
  int unsigned top;
  top = $bits(`ADC_TB_CONTEXT_MEM[0]) - 1;
  `ADC_TB_CONTEXT_MEM[thread][top] = !`ADC_TB_CONTEXT_MEM[thread][top];
  return 1;
endfunction

// Flips the lowest bit of one semaphore entry
function automatic bit flip_sem_entry(int unsigned sem);
  `ADC_TB_SEM_TABLE[sem][0] = !`ADC_TB_SEM_TABLE[sem][0];
  return 1;
endfunction
`endif
