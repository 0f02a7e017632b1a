// Domain table and dispatch link of the order tracker. The tail of each domain is kept in
// two RAM banks split by the low domain bit and cleared after reset. A link request reads
// its bank in L0. L1 takes the tail from the side-write buffer, the writes of the last two
// cycles or the RAM, checks it against the thread table and registers the link, and L2
// writes the thread table and the context RAM from that register.
module adc_trk_dom
  import adc_pkg::*;
  import adc_trk_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    input  logic      link_valid_i,
    output logic      link_ready_o,
    input  link_req_t link_i,
    output logic      linked_valid_o,
    output thread_t   linked_thread_o,

    input entry_t  table_i      [NUM_THREADS],
    input unlink_t unlink_i     [          2],
    input hold_t   hold_insert_i,
    input hold_t   hold_flush_i,

    input  side_write_t side_i,
    output logic        side_ready_o,

    output link_event_t  link_o,
    output link_flight_t flight_o,
    output logic         context_we_o,
    output thread_t      context_waddr_o,
    output context_t     context_wdata_o,
    output flush_req_t   flush_req_o
);

  `include "adc_assert.svh"

  localparam int unsigned BANK_AW = $clog2(DOMAIN_BANK_DEPTH);

  typedef logic [BANK_AW-1:0] bank_addr_t;

  // Bank initialization
  bank_addr_t init_count;
  logic       init_writing;
  logic       init_done;

  assign init_done_o = init_done;

  // Banks, with the write port registered. The link's write is carried by the L2 registers
  // and the other writers' by their own, so that the stall only selects the L2 load.
  logic                     write_en    [2];
  bank_addr_t               write_addr  [2];
  tail_entry_t              write_data  [2];
  logic                     l2_write    [2];
  logic                     other_we    [2];
  bank_addr_t               other_addr  [2];
  logic                     other_we_q  [2];
  bank_addr_t               other_addr_q[2];
  tail_entry_t              other_data_q[2];
  logic                     bank_re     [2];
  bank_addr_t               bank_raddr  [2];
  logic        [TAIL_W-1:0] bank_rdata  [2];
  logic                     bank_perr   [2];

  adc_ram_1r1w #(
      .DEPTH(DOMAIN_BANK_DEPTH),
      .WIDTH(TAIL_W)
  ) u_even_ram (
      .clk_i        (clk_i),
      .we_i         (write_en[0]),
      .waddr_i      (write_addr[0]),
      .wdata_i      (write_data[0]),
      .re_i         (bank_re[0]),
      .raddr_i      (bank_raddr[0]),
      .rdata_o      (bank_rdata[0]),
      .rparity_err_o(bank_perr[0])
  );

  adc_ram_1r1w #(
      .DEPTH(DOMAIN_BANK_DEPTH),
      .WIDTH(TAIL_W)
  ) u_odd_ram (
      .clk_i        (clk_i),
      .we_i         (write_en[1]),
      .waddr_i      (write_addr[1]),
      .wdata_i      (write_data[1]),
      .re_i         (bank_re[1]),
      .raddr_i      (bank_raddr[1]),
      .rdata_o      (bank_rdata[1]),
      .rparity_err_o(bank_perr[1])
  );

  // Link stage registers
  logic        l1_valid_q;
  link_req_t   l1_q;
  logic        l2_valid_q;
  link_req_t   l2_q;
  logic        l2_has_tail_q;
  thread_t     l2_tail_q;
  logic        l2_turn_q;
  logic        linked_valid_q;
  thread_t     linked_thread_q;

  // Write made to each bank in the previous cycle, which the read of that cycle missed
  logic        fwd_valid_q     [2];
  bank_addr_t  fwd_index_q     [2];
  tail_entry_t fwd_entry_q     [2];

  // Side-write buffer
  logic        buf_valid_q;
  logic        buf_waited_q;
  domain_t     buf_domain_q;
  tail_entry_t buf_entry_q;

  logic        l1_bank;
  bank_addr_t  l1_index;
  thread_t     tail;
  logic        tail_from_ram;
  (* keep *)logic        parity_bad;
  logic        tail_in_domain;
  (* keep *)logic        corrupt;
  logic        tail_bad;
  logic        held;
  logic        l1_stall;
  logic        l1_fire;
  logic        link_fire;
  logic        force_drain;
  logic        buf_cancel;

  // Copies of the tail check of a valid L1 for the select registers, each bank's read port,
  // the link ready and the flush request. They are under dont_touch so that synthesis gives each
  // its own gate behind the kept parity and corrupt nets, because one shared net fanned out to
  // over a hundred loads through a slow buffer tree right behind the table lookup.
  (* dont_touch = "true" *)logic        tail_bad_select;
  (* dont_touch = "true" *)logic        tail_bad_read   [2];
  (* dont_touch = "true" *)logic        tail_bad_load;
  (* dont_touch = "true" *)logic        tail_bad_flush;
  logic        l1_load;

  assign l1_bank  = l1_q.domain[0];
  assign l1_index = l1_q.domain[DOMAIN_W-1:1];

  // Newest tail of the linking domain. A write leaves the registered port one cycle after
  // its decision, so the two writes that the read of the previous cycle missed are forwarded.
  // Each source is checked against the table before the choice, so that the stall does not
  // wait for the choice and a second lookup. The bank sources are checked in both banks and
  // the bank is picked after the lookup, which keeps the bank select off the lookup's address.
  // The link's write in the port is taken apart from the other writers' and needs no lookup,
  // as its tail is the thread in L2 (see below).
  localparam int unsigned SOURCES = 7;

  tail_entry_t               source_tail     [SOURCES];
  logic                      source_in_domain[SOURCES];
  logic                      source_tail_flag[SOURCES];
  logic                      source_turn     [SOURCES];
  logic                      source_flight   [SOURCES];
  logic                      source_corrupt  [SOURCES];
  logic                      flight_domain;

  // Source of the next cycle's tail, one-hot over the sources or the link in L2, and whether
  // the domains of L1 and L2 match. Both are decided a cycle ahead, so that the wide tail
  // select starts at flops instead of behind the domain compares.
  logic        [SOURCES-1:0] source_sel_d;
  logic        [SOURCES-1:0] source_sel_q;
  logic                      link_sel_d;
  logic                      link_sel_q;
  logic                      flight_domain_d;
  logic                      flight_domain_q;
  logic                      tail_flag;
  logic                      tail_turn;
  logic                      tail_flight;

  // A tail still in L2 is not in the table yet. It is written as the linked tail of its
  // domain, without the turn of a passed thread, so the check takes it as such.
  assign source_tail[0] = buf_entry_q;
  assign source_tail[1] = other_data_q[0];
  assign source_tail[2] = other_data_q[1];
  assign source_tail[3] = fwd_entry_q[0];
  assign source_tail[4] = fwd_entry_q[1];
  assign source_tail[5] = tail_entry_t'(bank_rdata[0]);
  assign source_tail[6] = tail_entry_t'(bank_rdata[1]);

  // Load enables of L1, one for each slice of its register and each domain copy of the
  // table lookup. The load comes from the tail check late in the cycle, and one net would
  // drive over a hundred enables, so every copy has its own tail check gate.
  localparam int unsigned DOMAIN_COPIES = 8;
  localparam int unsigned L1_SLICES = 4;
  localparam int unsigned LOADS = DOMAIN_COPIES + L1_SLICES;
  localparam int unsigned LINK_W = $bits(link_req_t);
  localparam int unsigned SLICE_W = (LINK_W + L1_SLICES - 1) / L1_SLICES;

  logic    load_copy     [        LOADS];
  logic    domain_load   [DOMAIN_COPIES];
  domain_t l1_domain_copy[DOMAIN_COPIES];

  adc_trk_dom_look #(
      .SOURCES(SOURCES),
      .DOMAIN_COPIES(DOMAIN_COPIES)
  ) u_look (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .load_i            (domain_load),
      .domain_i          (link_i.domain),
      .domain_copy_o     (l1_domain_copy),
      .table_i           (table_i),
      .source_tail_i     (source_tail),
      .flight_domain_i   (flight_domain),
      .flight_thread_i   (l2_q.thread),
      .source_in_domain_o(source_in_domain),
      .source_tail_flag_o(source_tail_flag),
      .source_turn_o     (source_turn),
      .source_flight_o   (source_flight),
      .source_corrupt_o  (source_corrupt)
  );

  // The source is chosen from registers only
  always_comb begin
    tail           = '0;
    tail_in_domain = 1'b0;
    tail_flag      = 1'b0;
    tail_turn      = 1'b0;
    tail_flight    = 1'b0;
    for (int k = 0; k < SOURCES; k++) begin
      tail |= source_sel_q[k] ? source_tail[k].tail : '0;
      tail_in_domain |= source_sel_q[k] && source_in_domain[k];
      tail_flag |= source_sel_q[k] && source_tail_flag[k];
      tail_turn |= source_sel_q[k] && source_turn[k];
      tail_flight |= source_sel_q[k] && source_flight[k];
    end
    if (link_sel_q) begin
      tail           = l2_q.thread;
      tail_in_domain = 1'b1;
      tail_flag      = 1'b1;
      tail_flight    = 1'b1;
    end
  end

  assign tail_from_ram = source_sel_q[5] || source_sel_q[6];
  assign flight_domain = flight_domain_q;

  assign parity_bad = (source_sel_q[5] && bank_perr[0]) || (source_sel_q[6] && bank_perr[1]);

  // The sources are one-hot and the link in L2 is never corrupt, so each source is checked
  // on its own and only the results are merged.
  always_comb begin
    corrupt = 1'b0;
    for (int k = 0; k < SOURCES; k++) begin
      corrupt |= source_sel_q[k] && source_corrupt[k];
    end
  end

  assign tail_bad = parity_bad || corrupt;

  assign held = (hold_insert_i.valid && (hold_insert_i.domain == l1_q.domain)) ||
                (hold_flush_i.valid && (hold_flush_i.domain == l1_q.domain));
  assign l1_stall = l1_valid_q && (held || tail_bad);
  assign l1_fire = l1_valid_q && !l1_stall;

  // The buffer drains when L1 leaves its bank alone. Once it has waited, L0 takes nothing
  // for a cycle so that L1 is idle in the next one.
  assign force_drain = buf_valid_q && buf_waited_q;
  assign link_fire = link_valid_i && link_ready_o;
  assign buf_cancel = l1_fire && source_sel_q[0];
  assign side_ready_o = !buf_valid_q;

  // Both outcomes of the tail check. The check comes from the RAM read data at the end of
  // the cycle, so every register behind the stall is computed for a good tail (0) and for a
  // bad one (1) from the early terms, and the check only picks between the two.
  logic link_open;
  logic ready_if    [2];
  logic l1_fire_if  [2];
  logic link_fire_if[2];

  assign link_open       = init_done && !force_drain;
  assign ready_if[0]     = link_open && (!l1_valid_q || !held);
  assign ready_if[1]     = link_open && !l1_valid_q;
  assign l1_fire_if[0]   = l1_valid_q && !held;
  assign l1_fire_if[1]   = 1'b0;
  assign link_fire_if[0] = link_valid_i && ready_if[0];
  assign link_fire_if[1] = link_valid_i && ready_if[1];

  // Both outcomes agree while L1 is empty, and the copies take l1_valid_q in so that the
  // picks stay known in a netlist run from power-up, before the banks are first read.
  assign tail_bad_select = l1_valid_q && (parity_bad || corrupt);
  assign tail_bad_load   = l1_valid_q && (parity_bad || corrupt);
  assign tail_bad_flush  = l1_valid_q && (parity_bad || corrupt);
  assign link_ready_o    = tail_bad_load ? ready_if[1] : ready_if[0];
  assign l1_load         = tail_bad_load ? link_fire_if[1] : link_fire_if[0];

  for (genvar c = 0; c < LOADS; c++) begin : g_load
    (* dont_touch = "true" *)logic tail_bad_copy;
    (* keep *)logic load;

    assign tail_bad_copy = l1_valid_q && (parity_bad || corrupt);
    assign load = tail_bad_copy ? link_fire_if[1] : link_fire_if[0];
    assign load_copy[c] = load;

`ifndef SYNTHESIS
    `ADC_ASSERT(LoadCopyKept, load_copy[c] == l1_load)
`endif
  end

  for (genvar c = 0; c < DOMAIN_COPIES; c++) begin : g_domain_load
    assign domain_load[c] = load_copy[L1_SLICES+c];
  end

  // Flush of a corrupt entry, asked for until the flush holds the domain
  always_comb begin
    flush_req_o        = '0;
    flush_req_o.valid  = l1_valid_q && !held && tail_bad_flush;
    flush_req_o.domain = l1_q.domain;
    flush_req_o.kind   = parity_bad ? ERR_PARITY_DOMAIN : ERR_TAIL;
    flush_req_o.thread = parity_bad ? l1_q.thread : tail;
  end

  // L2 write. A tail released or moved in the L1 cycle is unlinked in the table by now, and
  // one that leaves in this cycle is in the commit's unlink. Either way the new entry becomes
  // the head of an empty domain. The old tail's successor is written from the flops alone,
  // even when the tail leaves now, so that the late unlink only reaches the new entry's head
  // and turn. An unlinked entry's successor is never read.
  logic tail_stayed;
  logic tail_leaving;
  logic has_tail;

  assign tail_stayed = l2_has_tail_q && table_i[l2_tail_q].linked;
  assign tail_leaving = (unlink_i[0].valid && (unlink_i[0].thread == l2_tail_q)) ||
                        (unlink_i[1].valid && (unlink_i[1].thread == l2_tail_q));
  assign has_tail = tail_stayed && !tail_leaving;

  always_comb begin
    link_o          = '0;
    link_o.valid    = l2_valid_q;
    link_o.thread   = l2_q.thread;
    link_o.domain   = l2_q.domain;
    link_o.stamp    = l2_q.stamp;
    link_o.cls      = l2_q.cls;
    link_o.head     = !has_tail;
    link_o.turn     = !has_tail || l2_turn_q;
    link_o.has_tail = tail_stayed;
    link_o.tail     = l2_tail_q;
  end

  // The compare port counts a link in L2 as the head it will be. The commit of this cycle is
  // left out, because the compare only runs on a held domain, whose packets do not commit.
  assign flight_o.valid         = l2_valid_q;
  assign flight_o.thread        = l2_q.thread;
  assign flight_o.domain        = l2_q.domain;
  assign flight_o.head          = !tail_stayed;

  assign context_we_o           = l2_valid_q;
  assign context_waddr_o        = l2_q.thread;
  assign context_wdata_o.length = l2_q.length;
  assign context_wdata_o.handle = l2_q.handle;

  // Bank read ports. A stalled L1 reads its own bank again and a free L1 takes the next
  // link. Enable and address are prepared for both outcomes of the tail check, which picks
  // them through the bank's own copy.
  logic       link_bank_re[2];
  logic       read_link_if[2] [2];

  (* keep *)logic       re_if       [2] [2];
  (* keep *)bank_addr_t raddr_if    [2] [2];

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      link_bank_re[b] = link_valid_i && link_open && (int'(link_i.domain[0]) == b);
      read_link_if[b][0] = link_bank_re[b] && !(l1_valid_q && held);
      read_link_if[b][1] = link_bank_re[b] && !l1_valid_q;
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_read
    for (genvar o = 0; o < 2; o++) begin : g_outcome
      assign re_if[b][o] = read_link_if[b][o] || (l1_valid_q && (o == 1 || held) && (l1_bank == b));
      assign raddr_if[b][o] = read_link_if[b][o] ? link_i.domain[DOMAIN_W-1:1] : l1_index;
    end

    assign tail_bad_read[b] = l1_valid_q && (parity_bad || corrupt);
    assign bank_re[b] = tail_bad_read[b] ? re_if[b][1] : re_if[b][0];
    assign bank_raddr[b] = tail_bad_read[b] ? raddr_if[b][1] : raddr_if[b][0];
  end

  adc_trk_dom_write u_write (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_writing_o(init_writing),
      .init_count_o  (init_count),
      .init_done_o   (init_done),
      .buf_valid_i   (buf_valid_q),
      .buf_domain_i  (buf_domain_q),
      .buf_entry_i   (buf_entry_q),
      .l1_index_i    (l1_index),
      .l2_valid_i    (l2_valid_q),
      .l2_domain_i   (l2_q.domain),
      .l2_thread_i   (l2_q.thread),
      .other_we_o    (other_we),
      .other_addr_o  (other_addr),
      .other_we_q_o  (other_we_q),
      .other_addr_q_o(other_addr_q),
      .other_data_q_o(other_data_q),
      .l2_write_o    (l2_write),
      .write_en_o    (write_en),
      .write_addr_o  (write_addr),
      .write_data_o  (write_data)
  );

  // Side-write buffer in the next cycle. A buffer write of the linking domain is cancelled
  // by the link's write, and one in the bank of a link that writes waits.
  logic    side_take;
  logic    buf_keep_if [2];
  logic    buf_valid_if[2];
  domain_t buf_domain_d;

  assign side_take = side_i.valid && side_ready_o;
  assign buf_domain_d = side_take ? side_i.domain : buf_domain_q;

  always_comb begin
    for (int o = 0; o < 2; o++) begin
      buf_keep_if[o] = buf_valid_q && !(l1_fire_if[o] && source_sel_q[0]) &&
          !(other_we[buf_domain_q[0]] && !(l1_fire_if[o] && (l1_bank == buf_domain_q[0])));
      buf_valid_if[o] = side_take || buf_keep_if[o];
    end
  end

  // Source select of the next cycle. Every compare is made both for the request on the link
  // port and for the link held in L1, and the fire of L0 and L1 in each outcome of the tail
  // check picks between the two results. The check then picks the outcome in front of the
  // select registers.
  logic                     link_bank;
  bank_addr_t               link_index;
  logic                     buf_new;
  logic                     buf_held;
  logic                     other_new;
  logic                     other_held;
  logic                     fwd_new;
  logic                     fwd_held;
  logic                     domain_same;
  logic                     next_bank;
  logic                     next_buf;
  logic                     next_other;
  logic                     next_fwd;
  logic       [SOURCES-1:0] source_sel_if   [2];
  logic                     link_sel_if     [2];
  logic                     flight_domain_if[2];
  logic                     l1_valid_if     [2];
  logic                     l1_valid_d;
  logic                     l2_valid_d;
  logic                     buf_valid_d;
  logic                     buf_keep;

  assign link_bank = link_i.domain[0];
  assign link_index = link_i.domain[DOMAIN_W-1:1];
  assign buf_new = buf_domain_d == link_i.domain;
  assign buf_held = buf_domain_d == l1_q.domain;
  assign other_new = other_we[link_bank] && (other_addr[link_bank] == link_index);
  assign other_held = other_we[l1_bank] && (other_addr[l1_bank] == l1_index);
  assign fwd_new = write_en[link_bank] && (write_addr[link_bank] == link_index);
  assign fwd_held = write_en[l1_bank] && (write_addr[l1_bank] == l1_index);
  assign domain_same = link_i.domain == l1_q.domain;

  // The next L2 write blocks the other writers' registered write in the bank of the next L1
  always_comb begin
    for (int o = 0; o < 2; o++) begin
      next_bank = link_fire_if[o] ? link_bank : l1_bank;
      next_buf = buf_valid_if[o] && (link_fire_if[o] ? buf_new : buf_held);
      next_other = link_fire_if[o] ?
          (other_new && !(l1_fire_if[o] && (l1_bank == link_bank))) :
          (other_held && !l1_fire_if[o]);
      next_fwd = link_fire_if[o] ? fwd_new : fwd_held;
      flight_domain_if[o] = l1_fire_if[o] && (!link_fire_if[o] || domain_same);
      l1_valid_if[o] = link_fire_if[o] || (l1_valid_q && !l1_fire_if[o]);

      source_sel_if[o] = '0;
      link_sel_if[o] = 1'b0;
      if (next_buf) begin
        source_sel_if[o][0] = 1'b1;
      end else if (flight_domain_if[o]) begin
        link_sel_if[o] = 1'b1;
      end else if (next_other) begin
        source_sel_if[o][1+int'(next_bank)] = 1'b1;
      end else if (next_fwd) begin
        source_sel_if[o][3+int'(next_bank)] = 1'b1;
      end else begin
        source_sel_if[o][5+int'(next_bank)] = 1'b1;
      end
    end
  end

  assign source_sel_d    = tail_bad_select ? source_sel_if[1] : source_sel_if[0];
  assign link_sel_d      = tail_bad_select ? link_sel_if[1] : link_sel_if[0];
  assign flight_domain_d = tail_bad_select ? flight_domain_if[1] : flight_domain_if[0];
  assign l1_valid_d      = tail_bad_select ? l1_valid_if[1] : l1_valid_if[0];
  assign l2_valid_d      = l1_fire_if[0] && !tail_bad_select;
  assign buf_valid_d     = tail_bad_select ? buf_valid_if[1] : buf_valid_if[0];
  assign buf_keep        = tail_bad_select ? buf_keep_if[1] : buf_keep_if[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_sel_q    <= SOURCES'(1) << 5;
      link_sel_q      <= 1'b0;
      flight_domain_q <= 1'b0;
    end else begin
      source_sel_q    <= source_sel_d;
      link_sel_q      <= link_sel_d;
      flight_domain_q <= flight_domain_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_valid_q      <= 1'b0;
      l1_q            <= '0;
      l2_valid_q      <= 1'b0;
      l2_q            <= '0;
      l2_has_tail_q   <= 1'b0;
      l2_tail_q       <= '0;
      l2_turn_q       <= 1'b0;
      linked_valid_q  <= 1'b0;
      linked_thread_q <= '0;
      buf_valid_q     <= 1'b0;
      buf_waited_q    <= 1'b0;
      buf_domain_q    <= '0;
      buf_entry_q     <= '0;
      for (int b = 0; b < 2; b++) begin
        fwd_valid_q[b] <= 1'b0;
        fwd_index_q[b] <= '0;
        fwd_entry_q[b] <= '0;
      end
    end else begin
      l1_valid_q <= l1_valid_d;
      for (int b = 0; b < int'(LINK_W); b++) begin
        if (load_copy[b/SLICE_W]) begin
          l1_q[b] <= link_i[b];
        end
      end
      // The data of L2 loads whenever L1 holds a link and only l2_valid_q waits for the
      // stall. Every reader of these registers qualifies them with l2_valid_q.
      l2_valid_q <= l2_valid_d;
      if (l1_valid_q) begin
        l2_q          <= l1_q;
        l2_has_tail_q <= tail_in_domain;
        l2_tail_q     <= tail;
        l2_turn_q     <= tail_turn;
      end
      linked_valid_q  <= l2_valid_q;
      linked_thread_q <= l2_q.thread;

      for (int b = 0; b < 2; b++) begin
        fwd_valid_q[b] <= write_en[b];
        fwd_index_q[b] <= write_addr[b];
        fwd_entry_q[b] <= write_data[b];
      end

      buf_valid_q  <= buf_valid_d;
      buf_domain_q <= buf_domain_d;
      if (side_take) begin
        buf_waited_q <= 1'b0;
        buf_entry_q  <= side_i.entry;
      end else if (buf_keep) begin
        buf_waited_q <= 1'b1;
      end
    end
  end

  assign linked_valid_o  = linked_valid_q;
  assign linked_thread_o = linked_thread_q;

  `ADC_HANDSHAKE(LinkHold, link_valid_i, link_ready_o, link_i)
  `ADC_KNOWN(LinkKnown, link_valid_i, link_i)
  `ADC_NEVER(LinkBeforeInit, link_ready_o && !init_done)
  `ADC_NEVER(SideWhileFull, side_i.valid && !side_ready_o)
  `ADC_NEVER(LinkedNotFree, link_o.valid && (table_i[link_o.thread].state != THR_FREE))
  `ADC_NEVER(FlightNotTail, l1_fire && flight_domain && !tail_flight)
  `ADC_NEVER(TailOtherDomain,
             l2_valid_q && tail_stayed && (table_i[l2_tail_q].domain != l2_q.domain))
  `ADC_COVER(CoverFlightTail, l1_fire && tail_flight)
  `ADC_COVER(CoverTailGone, l2_valid_q && l2_has_tail_q && !tail_stayed)
  `ADC_COVER(CoverTailLeaving, l2_valid_q && tail_stayed && tail_leaving)
  `ADC_COVER(CoverForward, l1_fire && !tail_from_ram)
  `ADC_COVER(CoverBufferBehindLink,
             l1_fire && buf_valid_q && !buf_cancel && (buf_domain_q[0] == l1_bank))

`ifndef SYNTHESIS
  // Write port decided and registered in one piece, as the reference for the split port
  logic        ref_we    [2];
  bank_addr_t  ref_addr  [2];
  tail_entry_t ref_data  [2];
  logic        ref_we_q  [2];
  bank_addr_t  ref_addr_q[2];
  tail_entry_t ref_data_q[2];

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      ref_we[b]   = 1'b0;
      ref_addr[b] = l1_index;
      ref_data[b] = '0;
      if (init_writing) begin
        ref_we[b]   = 1'b1;
        ref_addr[b] = init_count;
      end else if (l1_fire && (int'(l1_bank) == b)) begin
        ref_we[b]         = 1'b1;
        ref_data[b].valid = 1'b1;
        ref_data[b].tail  = l1_q.thread;
      end else if (buf_valid_q && !buf_cancel && (int'(buf_domain_q[0]) == b)) begin
        ref_we[b]   = 1'b1;
        ref_addr[b] = buf_domain_q[DOMAIN_W-1:1];
        ref_data[b] = buf_entry_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_we_q   <= '{default: '0};
      ref_addr_q <= '{default: '0};
      ref_data_q <= '{default: '0};
    end else begin
      ref_we_q   <= ref_we;
      ref_addr_q <= ref_addr;
      ref_data_q <= ref_data;
    end
  end

  // Source chosen within the cycle, as the reference for the registered select
  logic [SOURCES-1:0] ref_sel;
  logic               ref_link_sel;
  logic               ref_flight;

  assign ref_flight = l2_valid_q && (l2_q.domain == l1_q.domain);

  always_comb begin
    ref_sel      = '0;
    ref_link_sel = 1'b0;
    if (buf_valid_q && (buf_domain_q == l1_q.domain)) begin
      ref_sel[0] = 1'b1;
    end else if (ref_flight) begin
      ref_link_sel = 1'b1;
    end else if (!l2_write[l1_bank] && other_we_q[l1_bank] &&
                 (other_addr_q[l1_bank] == l1_index)) begin
      ref_sel[1+int'(l1_bank)] = 1'b1;
    end else if (fwd_valid_q[l1_bank] && (fwd_index_q[l1_bank] == l1_index)) begin
      ref_sel[3+int'(l1_bank)] = 1'b1;
    end else begin
      ref_sel[5+int'(l1_bank)] = 1'b1;
    end
  end

  `ADC_ASSERT(SourceSelectKept, (source_sel_q == ref_sel) && (link_sel_q == ref_link_sel))
  `ADC_ASSERT(FlightDomainKept, flight_domain_q == ref_flight)
  `ADC_NEVER(FlightBehindSource, flight_domain_q && (source_sel_q[SOURCES-1:1] != '0))

  // Tail chosen through the merged write port
  thread_t ref_tail;
  logic    ref_from_ram;

  always_comb begin
    ref_from_ram = 1'b0;
    if (buf_valid_q && (buf_domain_q == l1_q.domain)) begin
      ref_tail = buf_entry_q.tail;
    end else if (write_en[l1_bank] && (write_addr[l1_bank] == l1_index)) begin
      ref_tail = write_data[l1_bank].tail;
    end else if (fwd_valid_q[l1_bank] && (fwd_index_q[l1_bank] == l1_index)) begin
      ref_tail = fwd_entry_q[l1_bank].tail;
    end else begin
      ref_tail     = source_tail[5+int'(l1_bank)].tail;
      ref_from_ram = 1'b1;
    end
  end

  `ADC_ASSERT(TailAsWritePort,
              !l1_valid_q || ((tail == ref_tail) && (tail_from_ram == ref_from_ram)))

  // Stall and next state from the fire of L0 and L1, as the reference for the two outcomes
  logic               ref_stall;
  logic               ref_keep;
  logic               ref_next_buf;
  logic               ref_next_other;
  logic               ref_next_fwd;
  logic               ref_next_bank;
  logic               ref_flight_d;
  logic               ref_link_sel_d;
  logic [SOURCES-1:0] ref_sel_d;
  logic [        3:0] ref_valid_d;

  assign ref_stall = l1_valid_q && (held || parity_bad || (tail_in_domain && !tail_flag));

  always_comb begin
    ref_keep = buf_valid_q && !buf_cancel &&
        !(other_we[buf_domain_q[0]] && !(l1_fire && (l1_bank == buf_domain_q[0])));
    ref_next_bank = link_fire ? link_bank : l1_bank;
    ref_next_buf = (side_take || ref_keep) && (link_fire ? buf_new : buf_held);
    ref_next_other = link_fire ? (other_new && !(l1_fire && (l1_bank == link_bank))) :
        (other_held && !l1_fire);
    ref_next_fwd = link_fire ? fwd_new : fwd_held;
    ref_flight_d = l1_fire && (!link_fire || domain_same);
    ref_valid_d = {link_fire || (l1_valid_q && !l1_fire), l1_fire, ref_keep, side_take || ref_keep};
    ref_sel_d = '0;
    ref_link_sel_d = 1'b0;
    if (ref_next_buf) begin
      ref_sel_d[0] = 1'b1;
    end else if (ref_flight_d) begin
      ref_link_sel_d = 1'b1;
    end else if (ref_next_other) begin
      ref_sel_d[1+int'(ref_next_bank)] = 1'b1;
    end else if (ref_next_fwd) begin
      ref_sel_d[3+int'(ref_next_bank)] = 1'b1;
    end else begin
      ref_sel_d[5+int'(ref_next_bank)] = 1'b1;
    end
  end

  `ADC_ASSERT(SourceOneHot, $onehot({source_sel_q, link_sel_q}))
  `ADC_ASSERT(StallAsChecks, l1_stall == ref_stall)
  `ADC_ASSERT(ReadyAsFire, link_ready_o == (init_done && (!l1_valid_q || l1_fire) && !force_drain))
  `ADC_ASSERT(LoadAsFire, l1_load == link_fire)
  `ADC_ASSERT(
      NextSelectAsFire,
      {source_sel_d, link_sel_d, flight_domain_d} == {ref_sel_d, ref_link_sel_d, ref_flight_d})
  `ADC_ASSERT(NextValidAsFire, {l1_valid_d, l2_valid_d, buf_keep, buf_valid_d} == ref_valid_d)

  for (genvar c = 0; c < DOMAIN_COPIES; c++) begin : g_copy_check
    `ADC_ASSERT(DomainCopyKept, l1_domain_copy[c] == l1_q.domain)
  end

  for (genvar b = 0; b < 2; b++) begin : g_write_check
    `ADC_ASSERT(WriteEnableKept, write_en[b] == ref_we_q[b])
    `ADC_ASSERT(WriteAddressKept, write_addr[b] == ref_addr_q[b])
    `ADC_ASSERT(WriteDataKept, write_data[b] == ref_data_q[b])
    `ADC_ASSERT(ReadAsLinkOrStall,
                bank_re[b] == ((link_fire && (int'(link_i.domain[0]) == b)) ||
                               (l1_stall && (int'(l1_bank) == b))))
  end
`endif

endmodule
