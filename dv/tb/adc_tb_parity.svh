// Parity fault injection into the RAM simulation arrays
//
// The RAM wrapper keeps each entry in an array named mem with the parity bit on top, so
// flipping that bit makes the next read of the entry a parity error. The semaphore table
// is a flop array checked in every cycle, so one flipped bit fails in that same cycle.
// The semaphore unit's sequence RAM sits behind the same wrapper. These paths are the only
// internal names the testbench uses. An injection ends the exact check of the error log,
// because the event it causes has no fixed cycle.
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

function automatic bit flip_seq_entry(thread_t thread);
  return 0;
endfunction

function automatic bit write_domain_tail(int unsigned domain, thread_t tail, output logic [THREAD_W:0] old_data);
  old_data = '0;
  return 0;
endfunction
`else
`define ADC_TB_DOMAIN_BANK_MEM(bank) tb_top.u_dut.u_trk.u_dom.u_``bank``_ram.mem
`define ADC_TB_RECORD_MEM(port) tb_top.u_dut.u_trk.u_rec``port``_ram.mem
`define ADC_TB_CONTEXT_MEM tb_top.u_dut.u_trk.u_ctx_ram.mem
`define ADC_TB_SEM_TABLE tb_top.u_dut.u_sem.u_table.entry_q
`define ADC_TB_SEQ_MEM tb_top.u_dut.u_sem.u_grant.u_seq_ram.mem

// Flips the parity bit of one domain-table entry
function automatic bit flip_domain_entry(int unsigned domain);
  int unsigned top;
  env.model.window_break("parity fault injected");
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
  env.model.window_break("parity fault injected");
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
  env.model.window_break("parity fault injected");
  top = $bits(`ADC_TB_CONTEXT_MEM[0]) - 1;
  `ADC_TB_CONTEXT_MEM[thread][top] = !`ADC_TB_CONTEXT_MEM[thread][top];
  return 1;
endfunction

// Flips the lowest bit of one semaphore entry
function automatic bit flip_sem_entry(int unsigned sem);
  env.model.window_break("parity fault injected");
  `ADC_TB_SEM_TABLE[sem][0] = !`ADC_TB_SEM_TABLE[sem][0];
  return 1;
endfunction

// Flips the parity bit of the stored sequence number of one thread, leaving the number intact
function automatic bit flip_seq_entry(thread_t thread);
  int unsigned top;
  env.model.window_break("parity fault injected");
  top = $bits(`ADC_TB_SEQ_MEM[0]) - 1;
  `ADC_TB_SEQ_MEM[thread][top] = !`ADC_TB_SEQ_MEM[thread][top];
  return 1;
endfunction

// Writes a valid domain-table entry with another tail and a parity bit that still checks.
// The parity bit flips once for every data bit that changes, which holds for either
// sense of parity. Returns the old valid bit and tail, and 0 if the entry is not laid out
// as parity, valid and tail.
function automatic bit write_domain_tail(int unsigned domain, thread_t tail, output logic [THREAD_W:0] old_data);
  logic [THREAD_W+1:0] entry;
  logic [THREAD_W:0] data;
  env.model.window_break("domain-table tail rewritten");
  old_data = '0;
  if ($bits(`ADC_TB_DOMAIN_BANK_MEM(even)[0]) != THREAD_W + 2 || $bits(`ADC_TB_DOMAIN_BANK_MEM(odd)[0]) != THREAD_W + 2)
    return 0;
  if (domain % 2 == 0) entry = `ADC_TB_DOMAIN_BANK_MEM(even)[domain / 2];
  else entry = `ADC_TB_DOMAIN_BANK_MEM(odd)[domain / 2];
  old_data = entry[THREAD_W:0];
  data = {1'b1, tail};
  entry = {entry[THREAD_W+1] ^ (^(data ^ old_data)), data};
  if (domain % 2 == 0) `ADC_TB_DOMAIN_BANK_MEM(even)[domain / 2] = entry;
  else `ADC_TB_DOMAIN_BANK_MEM(odd)[domain / 2] = entry;
  return 1;
endfunction
`endif
