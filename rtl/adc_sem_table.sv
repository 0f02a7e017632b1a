// Semaphore table and waiter lists of the semaphore unit
//
// Each semaphore entry holds its owner and the head and tail of a waiter queue, with one parity
// bit, and the queues are doubly linked through per-thread next and prev pointers. In one cycle
// the table takes one pop, one unlink and one append, all from registered operands. The unlink
// never meets the others on one queue, and an append to a queue that pops in the same cycle is
// applied after the pop.
module adc_sem_table
  import adc_pkg::*;
(
    input logic clk_i,
    // The assertion macros also sample the reset, in disable iff.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Table view
    output logic    [NUM_SEMS-1:0] owned_o,
    output thread_t                owner_o      [NUM_SEMS],
    output logic    [NUM_SEMS-1:0] waiting_o,
    output thread_t                head_o       [NUM_SEMS],
    output logic    [NUM_SEMS-1:0] parity_fail_o,
    output logic    [NUM_SEMS-1:0] head_moved_o,

    // Node view
    output thread_mask_t linked_o,
    output sem_t         link_sem_o[NUM_THREADS],

    // Pop of a queue head, taking the semaphore or only dropping a cancelled node. The head is
    // the one read at the grant select, which the grant stage has checked against the entry's
    // moved flag, and comes both as a number and as a one-hot select. The pop takes the semaphore
    // if the head is live, and is held back while the head is gated by an older error grant.
    input logic    pop_try_i,
    input logic    pop_valid_i,
    input sem_t    pop_sem_i,
    input logic [NUM_SEMS-1:0] pop_sem_hot_i,
    input thread_t pop_head_i,
    input thread_mask_t pop_head_sel_i,
    input logic    pop_own_i,
    input logic    pop_gated_i,

    // Unlink of a cancelled node, given only while the node is linked to that semaphore
    input logic    unlink_valid_i,
    input thread_t unlink_thread_i,
    input thread_mask_t unlink_thread_hot_i,
    input sem_t    unlink_sem_i,
    input logic [NUM_SEMS-1:0] unlink_sem_hot_i,

    // Append at a queue tail, and the append before the parity check of its entry
    input logic    append_valid_i,
    input logic    append_try_i,
    input thread_t append_thread_i,
    input sem_t    append_sem_i,
    input logic [NUM_SEMS-1:0] append_sem_hot_i,

    // Semaphores freed by releases and thread ends
    input logic [NUM_SEMS-1:0] free_i,

    // Reset of one entry after a parity failure
    input logic                clear_valid_i,
    input sem_t                clear_sem_i,
    input logic [NUM_SEMS-1:0] clear_hot_i,

    // Nodes linked to the entry that is reset
    output thread_mask_t cleared_o
);

  `include "adc_assert.svh"

  typedef struct packed {
    logic    owned;
    thread_t owner;
    logic    waiting;
    thread_t head;
    thread_t tail;
    logic    parity;
  } entry_t;

  entry_t                      entry_q      [   NUM_SEMS];
  entry_t                      entry_d      [   NUM_SEMS];
  thread_mask_t                linked_q;
  thread_mask_t                linked_d;
  sem_t                        link_sem_q   [NUM_THREADS];
  sem_t                        link_sem_d   [NUM_THREADS];
  thread_t                     next_q       [NUM_THREADS];
  thread_t                     next_d       [NUM_THREADS];
  thread_t                     prev_q       [NUM_THREADS];
  thread_t                     prev_d       [NUM_THREADS];

  logic         [NUM_SEMS-1:0] parity_fail;
  logic         [NUM_SEMS-1:0] single;
  logic         [NUM_SEMS-1:0] head_moved_q;
  logic         [NUM_SEMS-1:0] head_moved_d;

  // Parity of every entry
  always_comb begin
    for (int s = 0; s < NUM_SEMS; s++) begin
      parity_fail[s] = ^entry_q[s];
      single[s]      = entry_q[s].head == entry_q[s].tail;
    end
  end

  // Parity of every node's pointers. The pop and the unlink read it beside the pointer, which
  // keeps a parity tree off the end of the read.
  thread_mask_t next_parity;
  thread_mask_t prev_parity;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      next_parity[t] = ^next_q[t];
      prev_parity[t] = ^prev_q[t];
    end
  end

  // Pop. The head of a popped entry is the one read at the select, because its moved flag is
  // clear, so the last node is found from the entry's own single-node flag. The successor is
  // read through the one-hot select of the head.
  thread_t pop_head;
  thread_t pop_next;
  logic    pop_next_parity;

  assign pop_head = pop_head_i;

  always_comb begin
    pop_next        = '0;
    pop_next_parity = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (pop_head_sel_i[t]) begin
        pop_next |= next_q[t];
        pop_next_parity |= next_parity[t];
      end
    end
  end

  // The pop is decided late, behind the parity check of the popped entry. Each entry forms its
  // own pop from its own parity and flags, because the 64-way OR of the grant stage's decision
  // reached the entries' field selects through a slow buffer chain. The nodes take the pop
  // through one gate per group that takes only if the group holds the popped head. From a single
  // gate it had a fan-out above 300.
  localparam int unsigned NODE_GROUP_W = (NUM_THREADS < 16) ? NUM_THREADS : 16;
  localparam int unsigned NODE_GROUPS = NUM_THREADS / NODE_GROUP_W;

  (* keep *) logic [NODE_GROUPS-1:0] pop_node_group;
  logic [NUM_SEMS-1:0] pop_here;
  logic [NUM_SEMS-1:0] own_here;

  always_comb begin
    for (int g = 0; g < int'(NODE_GROUPS); g++) begin
      pop_node_group[g] = pop_valid_i && (pop_head_sel_i[g*NODE_GROUP_W+:NODE_GROUP_W] != '0);
    end
    for (int s = 0; s < NUM_SEMS; s++) begin
      pop_here[s] = pop_try_i && pop_sem_hot_i[s] && entry_q[s].waiting && !parity_fail[s]
          && !head_moved_q[s] && !pop_gated_i;
      own_here[s] = pop_here[s] && pop_own_i;
    end
  end

  // Unlink
  logic    unlink_go;
  logic    unlink_is_head;
  logic    unlink_is_tail;
  thread_t unlink_next;
  thread_t unlink_prev;
  logic    unlink_next_parity;
  logic    unlink_prev_parity;

  // The node is read through the one-hot copy of the thread, to keep a thread decode off the
  // entry writes.
  always_comb begin
    unlink_next        = '0;
    unlink_prev        = '0;
    unlink_next_parity = 1'b0;
    unlink_prev_parity = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (unlink_thread_hot_i[t]) begin
        unlink_next |= next_q[t];
        unlink_prev |= prev_q[t];
        unlink_next_parity |= next_parity[t];
        unlink_prev_parity |= prev_parity[t];
      end
    end
  end

  // The entry is read through the one-hot copy of the semaphore, with the head and tail compared
  // on every entry ahead of the select. A binary select of the entry put the semaphore's decode
  // and its fan-out ahead of the pointer writes.
  logic [NUM_SEMS-1:0] unlink_at_head;
  logic [NUM_SEMS-1:0] unlink_at_tail;

  always_comb begin
    for (int s = 0; s < NUM_SEMS; s++) begin
      unlink_at_head[s] = entry_q[s].head == unlink_thread_i;
      unlink_at_tail[s] = entry_q[s].tail == unlink_thread_i;
    end
  end

  // An unlink on the queue that pops in the same cycle waits, and its node is picked again.
  assign unlink_go = unlink_valid_i && ((parity_fail & unlink_sem_hot_i) == '0)
      && !(pop_valid_i && ((pop_sem_hot_i & unlink_sem_hot_i) != '0));
  assign unlink_is_head = (unlink_at_head & unlink_sem_hot_i) != '0;
  assign unlink_is_tail = (unlink_at_tail & unlink_sem_hot_i) != '0;

  // Append, on the queue as it is after this cycle's pop. The pop is taken from the grant stage's
  // attempt and the moved flag alone, because an append is only done on a waiting entry that
  // passes parity, where the pop's other conditions hold. This keeps the parity check of the popped
  // entry off the pointer writes. The entry is selected by the one-hot copy of the semaphore, and
  // the single-node flag is formed on every entry ahead of the select.
  logic    append_waiting;
  thread_t append_tail;
  logic    append_single;

  always_comb begin
    append_waiting = 1'b0;
    append_tail    = '0;
    append_single  = 1'b0;
    for (int s = 0; s < NUM_SEMS; s++) begin
      if (append_sem_hot_i[s]) begin
        append_waiting |= entry_q[s].waiting;
        append_tail |= entry_q[s].tail;
        append_single |= single[s] && !head_moved_q[s];
      end
    end
    if (pop_try_i && ((pop_sem_hot_i & append_sem_hot_i) != '0) && append_single) begin
      append_waiting = 1'b0;
    end
  end

  // The entry written by the append checks its own parity and forms its own waiting flag, so
  // that the ORs over the entries reach only the node writes. The attempt, which comes late
  // behind the end compare, reaches the entries through one kept gate per group of semaphores
  // that takes only if the group holds the append's entry. As a single net it fed every entry
  // through a slow buffer tree. Each entry then forms the head write beside the tail write
  // rather than behind it, so neither waits on the other's fan-out.
  localparam int unsigned SEM_GROUP_W = (NUM_SEMS < 8) ? NUM_SEMS : 8;
  localparam int unsigned SEM_GROUPS = NUM_SEMS / SEM_GROUP_W;

  (* keep *)logic [SEM_GROUPS-1:0] append_group;
  logic [  NUM_SEMS-1:0] append_waiting_here;
  logic [  NUM_SEMS-1:0] append_here;
  (* keep *)logic [  NUM_SEMS-1:0] append_head_here;

  always_comb begin
    for (int g = 0; g < int'(SEM_GROUPS); g++) begin
      append_group[g] = append_try_i && (append_sem_hot_i[g*SEM_GROUP_W+:SEM_GROUP_W] != '0);
    end
    for (int s = 0; s < NUM_SEMS; s++) begin
      append_waiting_here[s] = entry_q[s].waiting
          && !(pop_try_i && pop_sem_hot_i[s] && single[s] && !head_moved_q[s]);
      append_here[s] = append_group[s/SEM_GROUP_W] && append_sem_hot_i[s] && !parity_fail[s];
      append_head_here[s] = append_group[s/SEM_GROUP_W] && append_sem_hot_i[s] && !parity_fail[s]
          && !append_waiting_here[s];
    end
  end

  // Queue half of each entry, formed twice side by side: after a pop of the entry and without
  // one. The pop decision comes behind the parity check of the popped entry, and the owner half
  // and the reset come late too, so all three only choose among values formed here. The parity
  // of each field is carried beside the field, because a parity tree after the last choice does
  // not fit in the cycle. Both candidates are kept, because synthesis otherwise merged the pop
  // back into the field selects.
  typedef struct packed {
    logic    waiting;
    thread_t head;
    thread_t tail;
  } queue_t;

  (* keep *)queue_t [NUM_SEMS-1:0] queue_pop;
  (* keep *)queue_t [NUM_SEMS-1:0] queue_stay;
  (* keep *)logic   [NUM_SEMS-1:0] queue_pop_parity;
  (* keep *)logic   [NUM_SEMS-1:0] queue_stay_parity;
  logic   [NUM_SEMS-1:0] stay_touched;
  logic                  append_parity;

  assign append_parity = ^append_thread_i;

  always_comb begin
    for (int s = 0; s < NUM_SEMS; s++) begin
      queue_t popped;
      queue_t stay;
      logic   popped_head_parity;
      logic   popped_tail_parity;
      logic   stay_head_parity;
      logic   stay_tail_parity;
      logic   popped_parity;
      logic   stay_parity;
      logic   popped_append_parity;
      logic   stay_append_parity;
      logic   unlink_here;

      // After a pop
      popped.waiting     = entry_q[s].waiting;
      popped.tail        = entry_q[s].tail;
      popped_tail_parity = ^entry_q[s].tail;
      if (single[s]) begin
        popped.waiting     = 1'b0;
        popped.head        = '0;
        popped.tail        = '0;
        popped_head_parity = 1'b0;
        popped_tail_parity = 1'b0;
      end else begin
        popped.head        = pop_next;
        popped_head_parity = pop_next_parity;
      end

      // Without a pop, where the unlink may apply. It is the entry's own form of unlink_go.
      stay.waiting     = entry_q[s].waiting;
      stay.head        = entry_q[s].head;
      stay.tail        = entry_q[s].tail;
      stay_head_parity = ^entry_q[s].head;
      stay_tail_parity = ^entry_q[s].tail;
      unlink_here      = unlink_sem_hot_i[s] && unlink_valid_i && !parity_fail[s];
      if (unlink_here) begin
        if (unlink_at_head[s] && unlink_at_tail[s]) begin
          stay.waiting     = 1'b0;
          stay.head        = '0;
          stay.tail        = '0;
          stay_head_parity = 1'b0;
          stay_tail_parity = 1'b0;
        end else if (unlink_at_head[s]) begin
          stay.head        = unlink_next;
          stay_head_parity = unlink_next_parity;
        end else if (unlink_at_tail[s]) begin
          stay.tail        = unlink_prev;
          stay_tail_parity = unlink_prev_parity;
        end
      end

      // Parity of each candidate without the append and with a tail append, formed ahead of the
      // append's late decision, which then only selects. An append to an empty queue leaves one
      // node as both head and tail, so its parity is the waiting bit alone.
      popped_parity        = popped.waiting ^ popped_head_parity ^ popped_tail_parity;
      stay_parity          = stay.waiting ^ stay_head_parity ^ stay_tail_parity;
      popped_append_parity = popped.waiting ^ popped_head_parity ^ append_parity;
      stay_append_parity   = stay.waiting ^ stay_head_parity ^ append_parity;

      // Append on either
      if (append_here[s]) begin
        popped.tail   = append_thread_i;
        stay.tail     = append_thread_i;
        popped_parity = popped_append_parity;
        stay_parity   = stay_append_parity;
      end
      if (append_head_here[s]) begin
        popped.waiting = 1'b1;
        popped.head    = append_thread_i;
        stay.waiting   = 1'b1;
        stay.head      = append_thread_i;
        popped_parity  = 1'b1;
        stay_parity    = 1'b1;
      end

      queue_pop[s]         = popped;
      queue_stay[s]        = stay;
      queue_pop_parity[s]  = popped_parity;
      queue_stay_parity[s] = stay_parity;
      stay_touched[s]      = unlink_here || append_here[s];
    end
  end

  // Entries. A free comes after a pop that takes the semaphore.
  always_comb begin
    for (int s = 0; s < NUM_SEMS; s++) begin
      entry_t entry;
      logic   owner_parity;
      logic   queue_parity;

      entry.owned  = entry_q[s].owned;
      entry.owner  = entry_q[s].owner;
      owner_parity = ^entry_q[s].owner;
      if (free_i[s]) begin
        entry.owned  = 1'b0;
        entry.owner  = '0;
        owner_parity = 1'b0;
      end else if (own_here[s]) begin
        entry.owned  = 1'b1;
        entry.owner  = pop_head;
        owner_parity = ^pop_head;
      end

      {entry.waiting, entry.head, entry.tail} = pop_here[s] ? queue_pop[s] : queue_stay[s];
      queue_parity = pop_here[s] ? queue_pop_parity[s] : queue_stay_parity[s];
      entry.parity = entry.owned ^ owner_parity ^ queue_parity;

      // An entry that is not written keeps its parity bit, so a failure stays visible until
      // its clear.
      if (clear_hot_i[s]) begin
        entry_d[s] = '0;
      end else if (pop_here[s] || stay_touched[s] || free_i[s]) begin
        entry_d[s] = entry;
      end else begin
        entry_d[s] = entry_q[s];
      end
    end
  end

  // The unlink, decided behind the parity check of its entry and the pop, reaches the nodes
  // through one gate per group in the same way as the pop. Its neighbours are decoded from
  // their pointers alone.
  thread_mask_t                   unlink_prev_hot;
  thread_mask_t                   unlink_next_hot;
  logic                           unlink_link;
  (* keep *)logic         [NODE_GROUPS-1:0] unlink_node_group;
  (* keep *)logic         [NODE_GROUPS-1:0] unlink_next_group;
  (* keep *)logic         [NODE_GROUPS-1:0] unlink_prev_group;

  assign unlink_prev_hot = NUM_THREADS'(1) << unlink_prev;
  assign unlink_next_hot = NUM_THREADS'(1) << unlink_next;
  assign unlink_link     = unlink_go && !unlink_is_head && !unlink_is_tail;

  always_comb begin
    for (int g = 0; g < int'(NODE_GROUPS); g++) begin
      unlink_node_group[g] = unlink_go && (unlink_thread_hot_i[g*NODE_GROUP_W+:NODE_GROUP_W] != '0);
      unlink_next_group[g] = unlink_link && (unlink_prev_hot[g*NODE_GROUP_W+:NODE_GROUP_W] != '0);
      unlink_prev_group[g] = unlink_link && (unlink_next_hot[g*NODE_GROUP_W+:NODE_GROUP_W] != '0);
    end
  end

  // Nodes
  always_comb begin
    linked_d   = linked_q;
    link_sem_d = link_sem_q;
    next_d     = next_q;
    prev_d     = prev_q;

    for (int t = 0; t < NUM_THREADS; t++) begin
      if (pop_node_group[t/NODE_GROUP_W] && pop_head_sel_i[t]) begin
        linked_d[t] = 1'b0;
      end
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      if (unlink_node_group[t/NODE_GROUP_W] && unlink_thread_hot_i[t]) begin
        linked_d[t] = 1'b0;
      end
      if (unlink_next_group[t/NODE_GROUP_W] && unlink_prev_hot[t]) begin
        next_d[t] = unlink_next;
      end
      if (unlink_prev_group[t/NODE_GROUP_W] && unlink_next_hot[t]) begin
        prev_d[t] = unlink_prev;
      end
    end

    if (append_valid_i) begin
      linked_d[append_thread_i]   = 1'b1;
      link_sem_d[append_thread_i] = append_sem_i;
      if (append_waiting) begin
        next_d[append_tail]     = append_thread_i;
        prev_d[append_thread_i] = append_tail;
      end
    end

    linked_d &= ~cleared_o;
  end

  // Nodes of the entry that is reset. The one-hot entry is folded into a row and a column of its
  // number, and each node reads both through its own semaphore. A compare with the binary index
  // in all 256 nodes put the index's broadcast and a compare behind the parity trees.
  localparam int unsigned COL_W = (SEM_W + 1) / 2;
  localparam int unsigned ROW_W = SEM_W - COL_W;
  localparam int unsigned ROW_INDEX_W = (ROW_W > 0) ? ROW_W : 1;

  (* keep *)logic [(1<<ROW_W)-1:0] clear_row;
  (* keep *)logic [(1<<COL_W)-1:0] clear_col;

  always_comb begin
    clear_row = '0;
    clear_col = '0;
    for (int s = 0; s < NUM_SEMS; s++) begin
      clear_row[s>>COL_W] |= clear_hot_i[s];
      clear_col[s%(1<<COL_W)] |= clear_hot_i[s];
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      cleared_o[t] = linked_q[t] && clear_row[ROW_INDEX_W'(link_sem_q[t]>>COL_W)]
          && clear_col[link_sem_q[t][COL_W-1:0]];
    end
  end

  // Entries whose head is rewritten in this cycle, for the grant stage's check of the head it
  // read at the select
  always_comb begin
    for (int s = 0; s < NUM_SEMS; s++) begin
      head_moved_d[s] = clear_hot_i[s] || pop_here[s]
          || (unlink_sem_hot_i[s] && unlink_valid_i && !parity_fail[s] && unlink_at_head[s])
          || (append_here[s] && !entry_q[s].waiting);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_moved_q <= '0;
      entry_q      <= '{default: '0};
      linked_q     <= '0;
      link_sem_q   <= '{default: '0};
      next_q       <= '{default: '0};
      prev_q       <= '{default: '0};
    end else begin
      head_moved_q <= head_moved_d;
      entry_q      <= entry_d;
      linked_q     <= linked_d;
      link_sem_q   <= link_sem_d;
      next_q       <= next_d;
      prev_q       <= prev_d;
    end
  end

  // Outputs
  always_comb begin
    for (int s = 0; s < NUM_SEMS; s++) begin
      owned_o[s]   = entry_q[s].owned;
      owner_o[s]   = entry_q[s].owner;
      waiting_o[s] = entry_q[s].waiting;
      head_o[s]    = entry_q[s].head;
    end
  end

  assign parity_fail_o = parity_fail;
  assign head_moved_o  = head_moved_q;
  assign linked_o      = linked_q;
  assign link_sem_o    = link_sem_q;

  // Operations only on healthy entries, and never a pop and an unlink on one queue
  `ADC_NEVER(PopBadEntry, pop_valid_i && (!entry_q[pop_sem_i].waiting || parity_fail[pop_sem_i]))
  `ADC_NEVER(PopNotHead, pop_valid_i && (entry_q[pop_sem_i].head != pop_head_i))
  `ADC_NEVER(PopWithoutTry, pop_valid_i && !pop_try_i)
  `ADC_ASSERT(PopHeadSelect, pop_try_i |-> (pop_head_sel_i == (NUM_THREADS'(1) << pop_head_i)))
  `ADC_ASSERT(UnlinkNodeLinked, unlink_valid_i |-> linked_q[unlink_thread_i])
  `ADC_ASSERT(UnlinkNodeSem, unlink_valid_i |-> (link_sem_q[unlink_thread_i] == unlink_sem_i))
  `ADC_NEVER(PopOwned, pop_valid_i && pop_own_i && entry_q[pop_sem_i].owned)
  `ADC_NEVER(AppendBadEntry, append_valid_i && parity_fail[append_sem_i])
  `ADC_NEVER(AppendLinked, append_valid_i && linked_q[append_thread_i])
  `ADC_NEVER(FreeBadEntry, (free_i & parity_fail) != '0)
  `ADC_NEVER(UnlinkAppendOneQueue, unlink_go && append_valid_i && (unlink_sem_i == append_sem_i))
  `ADC_NEVER(PopAppendOneThread, pop_valid_i && append_valid_i && (pop_head == append_thread_i))
  `ADC_ASSERT(UnlinkThreadHot,
              unlink_valid_i |-> (unlink_thread_hot_i == (NUM_THREADS'(1) << unlink_thread_i)))
  `ADC_ASSERT(UnlinkSemHot, unlink_valid_i |-> (unlink_sem_hot_i == (NUM_SEMS'(1) << unlink_sem_i)))
  `ADC_ASSERT(AppendSemHot, append_valid_i |-> (append_sem_hot_i == (NUM_SEMS'(1) << append_sem_i)))
  `ADC_ASSERT(AppendHere, append_here == (append_valid_i ? append_sem_hot_i : '0))
  `ADC_ASSERT(AppendHeadHere, append_head_here == (append_here & ~append_waiting_here))
  `ADC_NEVER(AppendWaitingHere,
             append_valid_i && ((append_sem_hot_i & append_waiting_here) != '0) != append_waiting)
  `ADC_COVER(AppendToFailing, append_try_i && ((parity_fail & append_sem_hot_i) != '0))
  `ADC_ASSERT(PopHere, pop_here == (pop_valid_i ? pop_sem_hot_i : '0))
  `ADC_ASSERT(PopSemHot, pop_try_i |-> (pop_sem_hot_i == (NUM_SEMS'(1) << pop_sem_i)))
  `ADC_ASSERT(ClearHot, clear_hot_i == (clear_valid_i ? (NUM_SEMS'(1) << clear_sem_i) : '0))
  `ADC_ASSERT(OpsKnown, !$isunknown({pop_valid_i, unlink_valid_i, append_valid_i, free_i,
                                     clear_valid_i}))

`ifndef SYNTHESIS
  // The nodes of the reset entry against a compare with its index
  thread_mask_t cleared_ref;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      cleared_ref[t] = clear_valid_i && linked_q[t] && (link_sem_q[t] == clear_sem_i);
    end
  end

  `ADC_ASSERT(ClearedNodes, cleared_o == cleared_ref)

  // Queue shape: every waiting queue runs from its head to its tail through linked nodes of that
  // semaphore, and holds exactly the nodes linked to it.
  logic queues_ok;

  always_comb begin
    int unsigned count[NUM_SEMS];
    thread_t node;
    queues_ok = 1'b1;
    node = '0;
    for (int s = 0; s < NUM_SEMS; s++) begin
      count[s] = 0;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (linked_q[t]) begin
        count[link_sem_q[t]]++;
      end
    end
    for (int s = 0; s < NUM_SEMS; s++) begin
      if (!parity_fail[s]) begin
        if (entry_q[s].waiting != (count[s] != 0)) begin
          queues_ok = 1'b0;
        end else if (entry_q[s].waiting) begin
          node = entry_q[s].head;
          for (int unsigned step = 1; step < count[s]; step++) begin
            if (!linked_q[node] || link_sem_q[node] != sem_t'(s)) begin
              queues_ok = 1'b0;
            end
            node = next_q[node];
          end
          if (node != entry_q[s].tail || !linked_q[node] || link_sem_q[node] != sem_t'(s)) begin
            queues_ok = 1'b0;
          end
        end
      end
    end
  end

  `ADC_ASSERT(QueuesConsistent, queues_ok)
`endif

endmodule
