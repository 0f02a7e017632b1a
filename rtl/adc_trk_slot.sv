// Choice of the commit slot. Every candidate is checked against the holds and the inserter,
// and the slot goes to the first one by the commit's priority. The record parity of the
// shared path and of the chain settles late, so we pick the source for each of its four
// outcomes and let the parity choose among the picks at the end. That choice is built once
// for every group of its consumers, so that no late net fans out wide.
module adc_trk_slot
  import adc_pkg::*;
  import adc_trk_pkg::*;
#(
    parameter int unsigned SELECT_COPIES = 1,
    parameter int unsigned SLOT_COPIES   = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Candidate registers
    input direct_t direct_i    [2],
    // The refused-pair mark of the shared-path register is read only by the chain lookup.
    /* verilator lint_off UNUSEDSIGNAL */
    input slow_t   slow_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input chain_t  chain_i,
    input logic    retry_wait_i,
    input logic    skid_busy_i,

    // Holds and the inserter
    input hold_t hold_insert_i,
    input hold_t hold_flush_i,
    input hold_t hold_expiry_i [3],
    input logic  insert_ready_i,

    // Record parity of the RAM data read in the previous cycle
    input logic record_perr_i[2],

    // Eligibility
    output logic direct_ok_o  [2],
    output logic slow_ok_o,
    output logic slow_to_ins_o,
    output logic slow_bad_o,
    output logic chain_bad_o,
    output logic pair_ok_o,
    output logic slow_first_o,

    // Copies of the source, one bit per source (slow, chain, direct 0, direct 1). Copy 0 also
    // drives the slow-first flag. A slot copy splits the slow bit by the pair: bit 0 without,
    // bit 1 with the pair, then chain, direct 0 and direct 1.
    output logic [3:0] select_o[SELECT_COPIES],
    output logic [4:0] slot_o  [  SLOT_COPIES]
);

  `include "adc_assert.svh"

  localparam int unsigned SOURCES = 4;
  localparam int unsigned SEL_SLOW = 0;
  localparam int unsigned SEL_CHAIN = 1;
  localparam int unsigned SEL_DIRECT0 = 2;
  localparam int unsigned SEL_DIRECT1 = 3;

  // Select and slot copies per copy of the late terms
  localparam int unsigned COPIES = SELECT_COPIES + SLOT_COPIES;
  localparam int unsigned COPIES_PER_CASE = 3;
  localparam int unsigned CASE_COPIES = (COPIES + COPIES_PER_CASE - 1) / COPIES_PER_CASE;

  typedef logic [SOURCES-1:0] source_mask_t;

  logic slow_first_q;

  // Hand-overs into the domain of an expiry on its way to commit wait until it has left, so
  // that a run of insertions cannot hold the domain at every retake of the expiry. An expiry
  // at commit needs no compare, because no hand-over can fire beside it (see
  // InsertBesideExpiry).
  function automatic logic expiry_guarded(hold_t guard[3], domain_t domain);
    logic hit;
    hit = 1'b0;
    for (int k = 0; k < 3; k++) hit = hit || (guard[k].valid && (guard[k].domain == domain));
    return hit;
  endfunction

  // Commit eligibility
  logic direct_ok      [2];
  logic direct_to_ins  [2];
  logic chain_clear;
  logic chain_ok;
  logic chain_bad;
  logic slow_clear;
  logic slow_ok;
  logic slow_bad;
  logic slow_to_ins;
  logic pair_ok;
  logic others_waiting;
  logic slow_ahead;
  logic chain_go;

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      // Only some fields of this entry are read here.
      /* verilator lint_off UNUSEDSIGNAL */
      cand_t cand;
      /* verilator lint_on UNUSEDSIGNAL */
      cand = direct_i[port].cand;
      direct_to_ins[port] = cand.retag && direct_i[port].older;
      direct_ok[port] = cand.valid && !direct_i[port].blocked &&
          !domain_held(hold_insert_i, hold_flush_i, cand.domain) &&
          !(cand.retag && domain_held(hold_insert_i, hold_flush_i, cand.retag_domain)) &&
          (!direct_to_ins[port] ||
           (insert_ready_i && !expiry_guarded(hold_expiry_i, cand.retag_domain)));
    end
  end

  // Parity of each candidate's half of the RAM, chosen once
  (* keep *)logic slow_perr;
  (* keep *)logic chain_perr;
  (* keep *)logic pair_perr;

  assign slow_perr = record_perr_i[slow_i.cand.thread[THREAD_W-1]];
  assign chain_perr = record_perr_i[chain_i.cand.thread[THREAD_W-1]];
  assign pair_perr = record_perr_i[slow_i.pair_thread[THREAD_W-1]];

  assign chain_bad = !chain_i.cand.synth && chain_perr;
  assign chain_clear = chain_i.cand.valid && !domain_held(
      hold_insert_i, hold_flush_i, chain_i.cand.domain
  ) && !(chain_i.cand.retag && domain_held(
      hold_insert_i, hold_flush_i, chain_i.cand.retag_domain
  ));
  assign chain_ok = chain_clear && !chain_bad;

  assign slow_to_ins = slow_i.cand.retag && slow_i.older && !slow_i.cand.flush;
  assign slow_bad = !slow_i.cand.synth && !slow_i.cand.flush && slow_perr;
  assign slow_clear = slow_i.cand.valid && !slow_i.blocked && (slow_i.cand.flush || !domain_held(
      hold_insert_i, hold_flush_i, slow_i.cand.domain
  )) && !(slow_i.cand.retag && !slow_i.cand.flush && domain_held(
      hold_insert_i, hold_flush_i, slow_i.cand.retag_domain
  )) && (!slow_to_ins || (insert_ready_i && !expiry_guarded(
      hold_expiry_i, slow_i.cand.retag_domain
  )));
  assign slow_ok = slow_clear && !slow_bad;
  assign pair_ok = slow_i.pair && !pair_perr;

  // Chain limit, only when another candidate could take the slot
  assign others_waiting = direct_ok[0] || direct_ok[1] || (slow_ok && !slow_i.cand.expiry);
  assign chain_go = chain_ok && ((32'(chain_i.index) <= CHAIN_LIMIT) || !others_waiting);

  // A retried candidate cannot lose again, and neither can the ones behind it while the retry
  // waits for its pick, so that one retry register is enough.
  assign slow_ahead = slow_ok && (slow_i.retry || retry_wait_i);

  // The shared path and the chain may commit only once their record parity and their holds
  // are known, and both come late. We pick the source for each of the four cases of these
  // two terms from the other candidates, and build the two terms once for every few select
  // copies. A parity error counts only for a candidate that is otherwise clear. The RAM
  // data of an idle candidate can be unknown in simulation, and the AND keeps it from the
  // pick. Bit 2 is the pair's parity for the slot copies. The case terms and the copies are
  // under dont_touch, because synthesis merges equal logic behind kept nets and would give
  // them one shared gate and buffer tree again.
  (* dont_touch = "true" *) source_mask_t pick_by_case[4];
  (* dont_touch = "true" *) logic [2:0] case_copy[CASE_COPIES];

  always_comb begin
    logic [1:0] ok;
    logic       others_case;
    logic       chain_case_go;
    for (int c = 0; c < 4; c++) begin
      ok = 2'(c);
      others_case = direct_ok[0] || direct_ok[1] || (ok[0] && !slow_i.cand.expiry);
      chain_case_go = ok[1] && ((32'(chain_i.index) <= CHAIN_LIMIT) || !others_case);
      pick_by_case[c] = '0;
      if (skid_busy_i) begin
        pick_by_case[c] = '0;
      end else if (ok[0] && (slow_i.cand.expiry || slow_i.retry || retry_wait_i)) begin
        pick_by_case[c][SEL_SLOW] = 1'b1;
      end else if (chain_case_go) begin
        pick_by_case[c][SEL_CHAIN] = 1'b1;
      end else if (ok[0] && slow_first_q) begin
        pick_by_case[c][SEL_SLOW] = 1'b1;
      end else if (direct_ok[0]) begin
        pick_by_case[c][SEL_DIRECT0] = 1'b1;
      end else if (direct_ok[1]) begin
        pick_by_case[c][SEL_DIRECT1] = 1'b1;
      end else if (ok[0]) begin
        pick_by_case[c][SEL_SLOW] = 1'b1;
      end
    end
    for (int b = 0; b < CASE_COPIES; b++) begin
      case_copy[b] = {pair_perr, chain_clear && !chain_bad, slow_clear && !slow_bad};
    end
  end

  // Select and slot copies
  (* dont_touch = "true" *) source_mask_t select_copy[SELECT_COPIES];
  (* dont_touch = "true" *) logic [4:0] slot_copy[SLOT_COPIES];

  function automatic source_mask_t pick_of(logic [1:0] ok, source_mask_t pick[4]);
    source_mask_t select;
    select = '0;
    for (int c = 0; c < 4; c++) select = select | ({SOURCES{ok == 2'(c)}} & pick[c]);
    return select;
  endfunction

  always_comb begin
    for (int s = 0; s < SELECT_COPIES; s++) begin
      select_copy[s] = pick_of(case_copy[s/COPIES_PER_CASE][1:0], pick_by_case);
    end
    for (int s = 0; s < SLOT_COPIES; s++) begin
      logic         [2:0] late;
      source_mask_t       select;
      late = case_copy[(SELECT_COPIES+s)/COPIES_PER_CASE];
      select = pick_of(late[1:0], pick_by_case);
      slot_copy[s] = {
        select[SEL_DIRECT1],
        select[SEL_DIRECT0],
        select[SEL_CHAIN],
        select[SEL_SLOW] && slow_i.pair && !late[2],
        select[SEL_SLOW] && !(slow_i.pair && !late[2])
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slow_first_q <= 1'b0;
    end else if (select_copy[0][SEL_SLOW]) begin
      slow_first_q <= 1'b0;
    end else if (slow_ok) begin
      slow_first_q <= 1'b1;
    end
  end

  assign direct_ok_o   = direct_ok;
  assign slow_ok_o     = slow_ok;
  assign slow_to_ins_o = slow_to_ins;
  assign slow_bad_o    = slow_bad;
  assign chain_bad_o   = chain_bad;
  assign pair_ok_o     = pair_ok;
  assign slow_first_o  = slow_first_q;
  assign select_o      = select_copy;
  assign slot_o        = slot_copy;

  `ADC_COVER(CoverChainLimit, chain_ok && !chain_go)
  `ADC_COVER(CoverAheadOfChain, slow_ahead && chain_ok && !slow_i.retry)
  `ADC_COVER(CoverInsertWaitsForExpiry,
             direct_i[0].cand.valid && direct_to_ins[0] && insert_ready_i && expiry_guarded(
             hold_expiry_i, direct_i[0].cand.retag_domain))

  // The pick by parity gives the plain priority of the sources, in every copy
`ifndef SYNTHESIS
  source_mask_t select_plain;
  logic [4:0] slot_plain;

  always_comb begin
    select_plain = '0;
    if (skid_busy_i) begin
      select_plain = '0;
    end else if (slow_ok && slow_i.cand.expiry) begin
      select_plain[SEL_SLOW] = 1'b1;
    end else if (slow_ahead) begin
      select_plain[SEL_SLOW] = 1'b1;
    end else if (chain_go) begin
      select_plain[SEL_CHAIN] = 1'b1;
    end else if (slow_ok && slow_first_q) begin
      select_plain[SEL_SLOW] = 1'b1;
    end else if (direct_ok[0]) begin
      select_plain[SEL_DIRECT0] = 1'b1;
    end else if (direct_ok[1]) begin
      select_plain[SEL_DIRECT1] = 1'b1;
    end else if (slow_ok) begin
      select_plain[SEL_SLOW] = 1'b1;
    end
    slot_plain = {
      select_plain[SEL_DIRECT1],
      select_plain[SEL_DIRECT0],
      select_plain[SEL_CHAIN],
      select_plain[SEL_SLOW] && pair_ok,
      select_plain[SEL_SLOW] && !pair_ok
    };
  end
`endif

  `ADC_NEVER(SelectOnehot, !$onehot0(select_plain))

  for (genvar s = 0; s < int'(SELECT_COPIES); s++) begin : g_select_check
    `ADC_NEVER(SelectCopy, select_copy[s] != select_plain)
  end

  for (genvar s = 0; s < int'(SLOT_COPIES); s++) begin : g_slot_check
    `ADC_NEVER(SlotCopy, slot_copy[s] != slot_plain)
  end

endmodule
