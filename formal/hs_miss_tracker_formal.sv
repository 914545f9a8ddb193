// Formal harness of the miss tracker at two banks, two entries and two pending slots.
module hs_miss_tracker_formal
  import hs_pkg::bank_req_t, hs_pkg::walk_req_t, hs_pkg::walk_done_t, hs_pkg::walk_ans_t;
  import hs_pkg::fill_report_t, hs_pkg::PORT_W, hs_pkg::MSHR_W, hs_pkg::TRACKER_W;
#(
    parameter  int unsigned NUM_BANKS     = 2,
    parameter  int unsigned ENTRIES       = 2,
    parameter  int unsigned PENDING_DEPTH = 2,
    parameter  int unsigned NUM_PORTS     = 4,
    parameter  int unsigned NUM_MSHRS     = 2,
    parameter  bit          BOUNDED       = 1'b0,  // walks, answers and reports come in time, none dropped
    parameter  int unsigned WALK_WAIT     = 2,
    parameter  int unsigned TAKE_WAIT     = 2,
    parameter  int unsigned BOUND         = 40,
    parameter  bit          SAFETY_CHECKS = 1'b1,  // answer, walk and FIFO properties
    parameter  bit          PLACE_CHECKS  = 1'b0,  // invariants that make the properties inductive
    localparam int unsigned BANK_W        = $clog2(NUM_BANKS),
    localparam int unsigned PAGE_W        = BANK_W + 1,  // two pages per bank
    localparam int unsigned PORT_SEL_W    = $clog2(NUM_PORTS),
    localparam int unsigned MSHR_SEL_W    = $clog2(NUM_MSHRS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // free inputs
    input logic [NUM_BANKS-1:0]                 i_miss_valid,
    input logic [NUM_BANKS-1:0][PORT_SEL_W-1:0] i_miss_port,
    input logic [NUM_BANKS-1:0][MSHR_SEL_W-1:0] i_miss_mshr,
    input logic [NUM_BANKS-1:0]                 i_miss_page,  // page bit above the bank bits
    input logic                                 i_walk_req_ready,
    input logic                                 i_walk_done_valid,
    input logic [TRACKER_W-1:0]                 i_walk_done_entry,
    input logic                                 i_walk_ans_ready,
    input logic                                 i_report_dropped,
    input logic                                 i_inv_valid,
    input hs_pkg::inv_t                         i_inv
);

  localparam int unsigned SLOTS = NUM_PORTS * NUM_MSHRS;  // one per L1 MSHR
  localparam int unsigned CAPACITY = ENTRIES + PENDING_DEPTH;
  localparam int unsigned REPORT_DELAY = 3;  // take, fill at the bank, report two cycles later
  localparam int unsigned AGE_W = $clog2(BOUND + 2);

  logic         inv_valid;
  hs_pkg::inv_t inv;

  `include "hs_miss_tracker_dut.svh"

  assign dut_rst_n = i_rst_n;
  assign inv_valid = i_inv_valid;
  assign inv       = i_inv;

  // RESET AT THE START
  // Reset may come back at any later cycle, in the middle of traffic.
  logic start_r = 1'b1;
  logic past_rst_n_r = 1'b0;

  always @(posedge i_clk) begin
    start_r      <= 1'b0;
    past_rst_n_r <= i_rst_n;
  end

  always_comb begin
    if (start_r) assume (!i_rst_n);
  end

  // BANK MISSES
  // One context and four pages, the low page bits naming the bank. Other
  // fields are tied to zero.
  logic [NUM_BANKS-1:0][PAGE_W-1:0] miss_page;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      miss_page[bank]                         = {i_miss_page[bank], BANK_W'(bank)};
      miss[bank]                              = '0;
      miss[bank].port                         = PORT_W'(i_miss_port[bank]);
      miss[bank].miss.mshr                    = MSHR_W'(i_miss_mshr[bank]);
      miss[bank].miss.vpn[PAGE_W-1:0]         = miss_page[bank];
    end
  end

  // L1 MSHRS
  // A slot per port and MSHR: free, waiting for its answer, or named in an
  // answer that the scheduler took and whose fill report is due.
  typedef enum logic [1:0] {
    SLOT_FREE     = 2'd0,
    SLOT_QUEUED   = 2'd1,  // offered by its bank, not yet taken
    SLOT_WAITING  = 2'd2,
    SLOT_ANSWERED = 2'd3
  } slot_e;

  slot_e [SLOTS-1:0]                slot_r;
  logic  [SLOTS-1:0][PAGE_W-1:0]    slot_page_r;
  logic  [SLOTS-1:0][TRACKER_W-1:0] slot_entry_r;
  logic  [SLOTS-1:0][AGE_W-1:0]     slot_age_r;

  function automatic int unsigned slot_of(logic [PORT_SEL_W-1:0] port, logic [MSHR_SEL_W-1:0] mshr);
    return int'(port) * NUM_MSHRS + int'(mshr);
  endfunction

  // A bank holds its miss until ready and offers a miss only for a free MSHR,
  // never for a page its port already waits on, and never beyond the
  // tracker's capacity, which covers every MSHR at full size.
  logic [NUM_BANKS-1:0] miss_hold_q;
  bank_req_t [NUM_BANKS-1:0] miss_q;
  logic [NUM_BANKS-1:0] offer_new;
  int unsigned          busy_slots;

  logic [NUM_BANKS-1:0][PAGE_W-1:0] miss_page_q;
  logic [NUM_BANKS-1:0]              bank_offer;  // the offer of the last cycle is still held

  assign bank_offer = past_rst_n_r ? miss_hold_q : '0;

  always @(posedge i_clk) begin
    miss_hold_q <= i_miss_valid & ~miss_ready;
    miss_q      <= miss;
    miss_page_q <= miss_page;
  end

  always_comb begin
    busy_slots = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      busy_slots = busy_slots + 32'(slot_r[slot] != SLOT_FREE);
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      offer_new[bank] = i_miss_valid[bank] && !(past_rst_n_r && miss_hold_q[bank]);
      if (i_rst_n && past_rst_n_r && miss_hold_q[bank]) assume (i_miss_valid[bank] && miss[bank] == miss_q[bank]);
      if (offer_new[bank]) begin
        assume (slot_r[slot_of(i_miss_port[bank], i_miss_mshr[bank])] == SLOT_FREE);
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (slot / NUM_MSHRS == int'(i_miss_port[bank]) && slot_r[slot] != SLOT_FREE) begin
            assume (slot_page_r[slot] != miss_page[bank]);
          end
        end
      end
    end
    if (offer_new[0] && offer_new[1]) begin
      assume (i_miss_port[0] != i_miss_port[1]);
      assume (busy_slots + 2 <= CAPACITY);
    end else if (|offer_new) begin
      assume (busy_slots + 1 <= CAPACITY);
    end
  end

  // WALKER POOL
  // A walk is answered once, for an entry that was sent to walk.
  logic [ENTRIES-1:0]      walking_r;
  logic [ENTRIES-1:0][2:0] walk_age_r;
  logic                    walk_fire;

  assign walk_fire = walk_req_valid && i_walk_req_ready;

  always_comb begin
    walk_done        = '0;
    walk_done.entry  = i_walk_done_entry;
    if (i_walk_done_valid) assume (32'(i_walk_done_entry) < ENTRIES && walking_r[i_walk_done_entry] && i_rst_n);
    if (BOUNDED) begin
      if (walk_req_valid) assume (i_walk_req_ready);
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (walking_r[entry] && walk_age_r[entry] >= 3'(WALK_WAIT)) assume (i_walk_done_valid);
      end
    end
  end

  always @(posedge i_clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (!i_rst_n) begin
        walking_r[entry] <= 1'b0;
      end else if (walk_fire && walk_req.entry == TRACKER_W'(entry)) begin
        walking_r[entry] <= 1'b1;
      end else if (i_walk_done_valid && i_walk_done_entry == TRACKER_W'(entry)) begin
        walking_r[entry] <= 1'b0;
      end
      if (!walking_r[entry]) walk_age_r[entry] <= '0;
      else if (walk_age_r[entry] != '1) walk_age_r[entry] <= walk_age_r[entry] + 1'b1;
    end
  end

  // SCHEDULER AND BANKS
  // The scheduler takes an answer when it likes, and the answer's bank
  // reports the fill a fixed time later, dropped or written.
  logic                                  take;
  logic [2:0]                            offer_age_r;
  logic [REPORT_DELAY-1:0]               report_pipe_r;
  logic [REPORT_DELAY-1:0][TRACKER_W-1:0] report_entry_r;
  logic [REPORT_DELAY-1:0][BANK_W-1:0]   report_bank_r;

  assign take = walk_ans_valid && i_walk_ans_ready;

  always_comb begin
    if (BOUNDED) begin
      if (walk_ans_valid && offer_age_r >= 3'(TAKE_WAIT)) assume (i_walk_ans_ready);
      assume (!i_report_dropped && !i_inv_valid);
    end
  end

  always @(posedge i_clk) begin
    if (!walk_ans_valid || take) offer_age_r <= '0;
    else if (offer_age_r != '1) offer_age_r <= offer_age_r + 1'b1;
    if (!i_rst_n) begin
      report_pipe_r <= '0;
    end else begin
      report_pipe_r <= {report_pipe_r[REPORT_DELAY-2:0], take};
    end
    report_entry_r <= {report_entry_r[REPORT_DELAY-2:0], walk_ans.entry};
    report_bank_r  <= {report_bank_r[REPORT_DELAY-2:0], walk_ans.tag.vpn[BANK_W-1:0]};
  end

  logic                 report_now;
  logic [TRACKER_W-1:0] report_entry;

  assign report_now   = report_pipe_r[REPORT_DELAY-1] && i_rst_n;
  assign report_entry = report_entry_r[REPORT_DELAY-1];

  always_comb begin
    report       = '0;
    report_valid = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      report[bank].entry   = report_entry;
      report[bank].dropped = i_report_dropped;
      report_valid[bank]   = report_now && report_bank_r[REPORT_DELAY-1] == BANK_W'(bank);
    end
  end

  // MSHR SLOT UPDATE
  logic [NUM_BANKS-1:0] miss_fire;

  assign miss_fire = i_miss_valid & miss_ready;

  always @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!i_rst_n) begin
        slot_r[slot] <= SLOT_FREE;
      end else begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (offer_new[bank] && slot_of(i_miss_port[bank], i_miss_mshr[bank]) == slot) begin
            slot_r[slot]      <= SLOT_QUEUED;
            slot_page_r[slot] <= miss_page[bank];
          end
          if (miss_fire[bank] && slot_of(i_miss_port[bank], i_miss_mshr[bank]) == slot) begin
            slot_r[slot] <= SLOT_WAITING;
          end
        end
        if (take && walk_ans.waiters.valid[slot/NUM_MSHRS]
            && walk_ans.waiters.mshr[slot/NUM_MSHRS] == MSHR_W'(slot % NUM_MSHRS)
            && slot_r[slot] == SLOT_WAITING) begin
          slot_r[slot]       <= SLOT_ANSWERED;
          slot_entry_r[slot] <= walk_ans.entry;
        end
        if (report_now && slot_r[slot] == SLOT_ANSWERED && slot_entry_r[slot] == report_entry) begin
          slot_r[slot] <= i_report_dropped ? SLOT_WAITING : SLOT_FREE;
        end
      end
      if (slot_r[slot] == SLOT_FREE || !i_rst_n) slot_age_r[slot] <= '0;
      else if (slot_age_r[slot] != '1) slot_age_r[slot] <= slot_age_r[slot] + 1'b1;
    end
  end

  // PROPERTIES
  logic [NUM_PORTS-1:0] answer_ok;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      answer_ok[port] = 1'b1;
      if (walk_ans.waiters.valid[port]) begin
        answer_ok[port] = 32'(walk_ans.waiters.mshr[port]) < NUM_MSHRS
            && slot_r[port*NUM_MSHRS+int'(walk_ans.waiters.mshr[port])] == SLOT_WAITING
            && slot_page_r[port*NUM_MSHRS+int'(walk_ans.waiters.mshr[port])] == walk_ans.tag.vpn[PAGE_W-1:0];
      end
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) a_reset_quiet : assert (miss_ready == '0 && !walk_req_valid && !walk_ans_valid);

    if (SAFETY_CHECKS && i_rst_n) begin
      // an answer names only misses waiting for it, on its own page, and
      // never a miss already in another answer
      if (take) begin
        a_answer_waiters : assert (&answer_ok);
        a_answer_ports : assert (walk_ans.waiters.valid[hs_pkg::MAX_PORTS-1:NUM_PORTS] == '0);
        a_answer_not_empty : assert (walk_ans.waiters.valid != '0);
        a_answer_page : assert (walk_ans.tag.vpn[hs_pkg::VPN_W-1:PAGE_W] == '0 && 32'(walk_ans.entry) < ENTRIES);
      end
      if (walk_req_valid) a_walk_entry : assert (32'(walk_req.entry) < ENTRIES && !walking_r[walk_req.entry[0+:$clog2(ENTRIES)]]);

      // the pending FIFO never overflows
      a_pending_room : assert (!(u_dut.u_pending.i_push && 32'(u_dut.u_pending.count_r) == PENDING_DEPTH));
    end

    // every miss is answered within the bound when the rest answers in time
    if (BOUNDED && i_rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) assert (slot_age_r[slot] <= AGE_W'(BOUND));
    end
  end

  // STATE INVARIANTS
  // Busy entries, the registered miss and the offered answer hold only the
  // harness's pages and context. These make the properties above inductive.
  always @(posedge i_clk) begin
    if (SAFETY_CHECKS && i_rst_n && past_rst_n_r) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (u_dut.state_r[entry] != 3'd0) begin
          assert (u_dut.key_r[entry].vpn[hs_pkg::VPN_W-1:PAGE_W] == '0 && u_dut.key_r[entry].ctx == '0);
          assert (u_dut.waiters_r[entry].valid[hs_pkg::MAX_PORTS-1:NUM_PORTS] == '0);
        end
        assert (u_dut.state_r[entry] <= 3'd6);
        assert ((u_dut.state_r[entry] == 3'd3) == walking_r[entry]);
      end
      if (u_dut.new_valid_r) assert (u_dut.new_miss_r.key.vpn[hs_pkg::VPN_W-1:PAGE_W] == '0 && u_dut.new_miss_r.key.ctx == '0
                                     && 32'(u_dut.new_miss_r.port) < NUM_PORTS);
      if (u_dut.retry_valid) assert (u_dut.retry_miss.key.vpn[hs_pkg::VPN_W-1:PAGE_W] == '0 && u_dut.retry_miss.key.ctx == '0
                                     && 32'(u_dut.retry_miss.port) < NUM_PORTS);
      if (u_dut.answer_valid_r) assert (u_dut.answer_tag_r.vpn[hs_pkg::VPN_W-1:PAGE_W] == '0
                                        && u_dut.answer_tag_r == hs_pkg::ctx_tag('0, u_dut.key_r[u_dut.answer_entry_r].vpn));
    end
  end

  // MISS PLACES
  // Where each L1 MSHR's miss sits inside the tracker: the two intake
  // registers, the pending head, the word behind it, the RAM words, or the
  // waiters of an open entry.
  localparam int unsigned PLACES = 4 + PENDING_DEPTH + ENTRIES;

  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [MSHR_W-1:0] mshr;
    logic [hs_pkg::VPN_W-1:0] vpn;
    hs_pkg::ctx_t ctx;
  } held_miss_t;

  held_miss_t [PENDING_DEPTH-1:0] ram_word;
  logic [PENDING_DEPTH-1:0]       ram_word_valid;
  held_miss_t                     head_word;
  held_miss_t                     next_word;
  logic [ENTRIES-1:0]             entry_open;

  for (genvar word = 0; word < PENDING_DEPTH; word++) begin : g_ram_word
    assign ram_word[word] = held_miss_t'(u_dut.u_pending.mem_r[word]);
  end

  assign head_word = held_miss_t'(u_dut.u_pending.head_r);
  assign next_word = held_miss_t'(u_dut.u_pending.next_r);

  // A word that joined an entry waits in the head or next register only to
  // be dropped, and a filling entry holds only its late waiters for a later
  // offer. Of two stored words the older is read first.
  logic                     head_live;
  logic                     next_live;
  logic [PENDING_DEPTH-1:0] ram_word_first;

  assign head_live = u_dut.u_pending.head_valid_r && !u_dut.u_pending.head_joined_r;
  assign next_live = u_dut.u_pending.next_valid_r && !u_dut.u_pending.next_joined_r;

  always_comb begin
    for (int word = 0; word < PENDING_DEPTH; word++) begin
      ram_word_valid[word] = u_dut.u_pending.stored_r[word];
      ram_word_first[word] = u_dut.u_pending.stored_r[word];
      for (int other = 0; other < PENDING_DEPTH; other++) begin
        if (other != word && u_dut.u_pending.stored_r[other] && u_dut.u_pending.u_age.older_r[other][word])
          ram_word_first[word] = 1'b0;
      end
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      entry_open[entry] = u_dut.state_r[entry] != 3'd0 && u_dut.state_r[entry] != 3'd6;
    end
  end

  // late waiters of a taken answer, those of its take cycle included
  function automatic logic entry_late(int entry, int port);
    return u_dut.late_r[entry][port] || (u_dut.take_entry_r[entry] && u_dut.take_late_r[port]);
  endfunction

  function automatic logic entry_holds(int entry, int port);
    return (entry_open[entry] || (u_dut.state_r[entry] == 3'd6 && entry_late(entry, port)))
        && u_dut.waiters_r[entry].valid[port];
  endfunction

  function automatic logic names_slot(logic valid, logic [PORT_W-1:0] port, logic [MSHR_W-1:0] mshr, int slot);
    return valid && 32'(port) == slot / NUM_MSHRS && 32'(mshr) == slot % NUM_MSHRS;
  endfunction

  function automatic logic names_any(logic [PORT_W-1:0] port, logic [MSHR_W-1:0] mshr);
    return 32'(port) < NUM_PORTS && 32'(mshr) < NUM_MSHRS;
  endfunction

  function automatic logic page_ok(logic [hs_pkg::VPN_W-1:0] vpn, hs_pkg::ctx_t ctx, logic [PAGE_W-1:0] page);
    return vpn == hs_pkg::VPN_W'(page) && ctx == '0;
  endfunction

  logic [SLOTS-1:0][PLACES-1:0] slot_place;
  logic [SLOTS-1:0]             slot_page_ok;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_place[slot] = '0;
      slot_page_ok[slot] = 1'b1;
      slot_place[slot][0] = names_slot(u_dut.compare_valid_r, u_dut.compare_miss_r.port, u_dut.compare_miss_r.mshr, slot);
      slot_place[slot][1] = names_slot(u_dut.new_valid_r, u_dut.new_miss_r.port, u_dut.new_miss_r.mshr, slot);
      slot_place[slot][2] = names_slot(head_live, head_word.port, head_word.mshr, slot);
      slot_place[slot][3] = names_slot(next_live, next_word.port, next_word.mshr, slot);
      if (slot_place[slot][0] && !page_ok(u_dut.compare_miss_r.key.vpn, u_dut.compare_miss_r.key.ctx, slot_page_r[slot]))
        slot_page_ok[slot] = 1'b0;
      if (slot_place[slot][1] && !page_ok(u_dut.new_miss_r.key.vpn, u_dut.new_miss_r.key.ctx, slot_page_r[slot]))
        slot_page_ok[slot] = 1'b0;
      if (slot_place[slot][2] && !page_ok(head_word.vpn, head_word.ctx, slot_page_r[slot])) slot_page_ok[slot] = 1'b0;
      if (slot_place[slot][3] && !page_ok(next_word.vpn, next_word.ctx, slot_page_r[slot])) slot_page_ok[slot] = 1'b0;
      for (int word = 0; word < PENDING_DEPTH; word++) begin
        slot_place[slot][4+word] = names_slot(ram_word_valid[word], ram_word[word].port, ram_word[word].mshr, slot);
        if (slot_place[slot][4+word] && !page_ok(ram_word[word].vpn, ram_word[word].ctx, slot_page_r[slot]))
          slot_page_ok[slot] = 1'b0;
      end
      for (int entry = 0; entry < ENTRIES; entry++) begin
        slot_place[slot][4+PENDING_DEPTH+entry] = entry_holds(entry, slot / NUM_MSHRS)
            && 32'(u_dut.waiters_r[entry].mshr[slot/NUM_MSHRS]) == slot % NUM_MSHRS;
        if (slot_place[slot][4+PENDING_DEPTH+entry]
            && !page_ok(u_dut.key_r[entry].vpn, u_dut.key_r[entry].ctx, slot_page_r[slot]))
          slot_page_ok[slot] = 1'b0;
      end
    end
  end

  // PLACE INVARIANTS
  // A waiting miss sits in exactly one place, on its own page, and nothing
  // else is held anywhere. A filling entry has one answered miss and one fill
  // report on its way, and the request, answer and pick registers agree with
  // the entry states. These make the safety properties provable by induction.
  logic [ENTRIES-1:0][REPORT_DELAY:0] reports_due;
  logic [ENTRIES-1:0][SLOTS:0]        answered_slots;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      reports_due[entry] = '0;
      answered_slots[entry] = '0;
      for (int stage = 0; stage < REPORT_DELAY; stage++) begin
        if (report_pipe_r[stage] && 32'(report_entry_r[stage]) == entry) reports_due[entry] = reports_due[entry] + 1'b1;
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_r[slot] == SLOT_ANSWERED && 32'(slot_entry_r[slot]) == entry) answered_slots[entry] = answered_slots[entry] + 1'b1;
      end
    end
  end

  always @(posedge i_clk) begin
    logic held;
    if (PLACE_CHECKS && i_rst_n) begin
      a_capacity : assert (busy_slots <= CAPACITY);
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (bank_offer[bank]) begin
          assert (names_any(miss_q[bank].port, miss_q[bank].miss.mshr) && miss_q[bank].miss.vpn == hs_pkg::VPN_W'(miss_page_q[bank])
                  && slot_page_r[slot_of(PORT_SEL_W'(miss_q[bank].port), MSHR_SEL_W'(miss_q[bank].miss.mshr))] == miss_page_q[bank]);
        end
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        held = 1'b0;
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (bank_offer[bank] && names_slot(1'b1, miss_q[bank].port, miss_q[bank].miss.mshr, slot)) held = 1'b1;
        end
        assert ((slot_r[slot] == SLOT_QUEUED) == held);
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int other = 0; other < SLOTS; other++) begin
          if (other != slot && other / NUM_MSHRS == slot / NUM_MSHRS && slot_r[slot] != SLOT_FREE
              && slot_r[other] != SLOT_FREE) begin
            assert (slot_page_r[slot] != slot_page_r[other]);
          end
        end
        if (slot_r[slot] == SLOT_WAITING) assert (slot_place[slot] != '0 && (slot_place[slot] & (slot_place[slot] - 1'b1)) == '0 && slot_page_ok[slot]);
        else assert (slot_place[slot] == '0);
        if (slot_r[slot] == SLOT_ANSWERED) begin
          assert (32'(slot_entry_r[slot]) < ENTRIES && u_dut.state_r[slot_entry_r[slot][0+:$clog2(ENTRIES)]] == 3'd6
                  && u_dut.waiters_r[slot_entry_r[slot][0+:$clog2(ENTRIES)]].valid[slot/NUM_MSHRS]
                  && 32'(u_dut.waiters_r[slot_entry_r[slot][0+:$clog2(ENTRIES)]].mshr[slot/NUM_MSHRS]) == slot % NUM_MSHRS
                  && page_ok(u_dut.key_r[slot_entry_r[slot][0+:$clog2(ENTRIES)]].vpn,
                             u_dut.key_r[slot_entry_r[slot][0+:$clog2(ENTRIES)]].ctx, slot_page_r[slot]));
        end
      end
      if (u_dut.compare_valid_r) assert (names_any(u_dut.compare_miss_r.port, u_dut.compare_miss_r.mshr));
      if (u_dut.new_valid_r) assert (names_any(u_dut.new_miss_r.port, u_dut.new_miss_r.mshr));
      if (head_live) assert (names_any(head_word.port, head_word.mshr));
      if (next_live) assert (names_any(next_word.port, next_word.mshr));
      for (int word = 0; word < PENDING_DEPTH; word++) begin
        if (ram_word_valid[word]) assert (names_any(ram_word[word].port, ram_word[word].mshr));
      end
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (entry_open[entry]) assert (u_dut.waiters_r[entry].valid[NUM_PORTS-1:0] != '0);
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (entry_open[entry] && u_dut.waiters_r[entry].valid[port]) assert (32'(u_dut.waiters_r[entry].mshr[port]) < NUM_MSHRS);
          if (u_dut.late_r[entry][port]) assert (u_dut.state_r[entry] == 3'd6 && u_dut.waiters_r[entry].valid[port]
                                                 && 32'(u_dut.waiters_r[entry].mshr[port]) < NUM_MSHRS);
          if (u_dut.state_r[entry] == 3'd6 && u_dut.waiters_r[entry].valid[port] && !entry_late(entry, port)) begin
            assert (32'(u_dut.waiters_r[entry].mshr[port]) < NUM_MSHRS
                    && slot_r[port*NUM_MSHRS+32'(u_dut.waiters_r[entry].mshr[port]) % NUM_MSHRS] == SLOT_ANSWERED
                    && 32'(slot_entry_r[port*NUM_MSHRS+32'(u_dut.waiters_r[entry].mshr[port]) % NUM_MSHRS]) == entry);
          end
        end
        if (u_dut.state_r[entry] == 3'd6) begin
          assert (reports_due[entry] == 1 && answered_slots[entry] != '0);
        end else begin
          assert (reports_due[entry] == 0);
        end
        assert ((u_dut.state_r[entry] == 3'd5) == (u_dut.answer_valid_r && 32'(u_dut.answer_entry_r) == entry));
        assert (u_dut.open_r[entry] == entry_open[entry] && u_dut.taken_r[entry] == (u_dut.state_r[entry] == 3'd6));
        assert ((u_dut.late_r[entry] & ~u_dut.waiters_r[entry].valid) == '0
                && (u_dut.state_r[entry] == 3'd6 || u_dut.late_r[entry] == '0));
        if (u_dut.take_late_r != '0 && u_dut.take_entry_r[entry])
          assert (u_dut.state_r[entry] == 3'd6 && (u_dut.take_late_r & ~u_dut.waiters_r[entry].valid) == '0
                  && (u_dut.take_late_r & u_dut.late_r[entry]) == '0
                  && report_pipe_r[0] && 32'(report_entry_r[0]) == entry);
        assert ((u_dut.state_r[entry] == 3'd2) == (u_dut.walk_req_valid_r && 32'(u_dut.walk_req_entry_r) == entry));
      end
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (u_dut.new_valid_r && u_dut.state_r[entry] != 3'd0) begin
          assert (u_dut.new_match_r[entry] == (u_dut.key_r[entry] == u_dut.new_miss_r.key));
        end
        if (head_live && u_dut.state_r[entry] != 3'd0) begin
          assert (u_dut.retry_match_r[entry] == (u_dut.key_r[entry] == u_dut.retry_miss.key));
        end
      end
      if (u_dut.walk_req_valid_r) a_request_entry : assert (32'(u_dut.walk_req_entry_r) < ENTRIES);
      if (u_dut.answer_valid_r) begin
        a_answer_copy : assert (32'(u_dut.answer_entry_r) < ENTRIES && u_dut.answer_onehot_r == ENTRIES'(1) << u_dut.answer_entry_r
                                && u_dut.answer_waiters_r == u_dut.waiters_r[u_dut.answer_entry_r]);
      end
      for (int stage = 0; stage < REPORT_DELAY; stage++) begin
        if (report_pipe_r[stage]) assert (32'(report_entry_r[stage]) < ENTRIES);
      end
      a_walk_pick : assert ((u_dut.walk_pick_r & ~u_dut.queued) == '0 && (|u_dut.queued) == (|u_dut.walk_pick_r)
                            && (u_dut.walk_pick_r & (u_dut.walk_pick_r - 1'b1)) == '0);
      a_free_pick : assert ((u_dut.free_pick_r & ~u_dut.free) == '0 && (|u_dut.free) == (|u_dut.free_pick_r)
                            && (u_dut.free_pick_r & (u_dut.free_pick_r - 1'b1)) == '0);
      a_answer_pick : assert ((u_dut.answer_pick & ~u_dut.done) == '0);
      for (int entry = 0; entry < ENTRIES; entry++) begin
        assert (u_dut.at_limit_r[entry] == (32'(u_dut.age_r[entry]) >= 32'(u_dut.AGE_LIMIT))
                && u_dut.offerable_r[entry] == (u_dut.done[entry] && !u_dut.at_limit_r[entry]));
      end
      if (!u_dut.u_pending.next_valid_r) a_pending_read : assert (32'(u_dut.u_pending.count_r) <= 1);
      a_pending_count : assert (32'(u_dut.u_pending.count_r) == 32'($countones(u_dut.u_pending.stored_r))
                                && (u_dut.u_pending.push_pick_r & (u_dut.u_pending.push_pick_r - 1'b1)) == '0
                                && (u_dut.u_pending.push_pick_r & u_dut.u_pending.stored_r) == '0
                                && (u_dut.u_pending.stored_r != '1 || u_dut.u_pending.push_pick_r == '0)
                                && 32'(u_dut.u_pending.count_r) + 32'(u_dut.compare_valid_r) + 32'(u_dut.new_valid_r) <= PENDING_DEPTH);
      // The push pick refills a cycle after a full store frees a word, and
      // no miss is registered then.
      if (u_dut.u_pending.push_pick_r == '0)
        a_push_pick_empty : assert (!u_dut.new_valid_r && !u_dut.compare_valid_r);
      a_pending_live : assert (u_dut.u_pending.head_live_r == head_live
                               && (!u_dut.u_pending.next_valid_r || u_dut.u_pending.next_from_r == '0
                                   || (u_dut.u_pending.next_from_r & (u_dut.u_pending.next_from_r - 1'b1)) == '0));
      if (u_dut.take_late_r != '0)
        a_take_entry : assert (u_dut.take_entry_r != '0 && (u_dut.take_entry_r & (u_dut.take_entry_r - 1'b1)) == '0);
      // two stored words are ordered one way
      if (u_dut.u_pending.stored_r == '1)
        a_pending_order : assert (u_dut.u_pending.u_age.older_r[0][1] != u_dut.u_pending.u_age.older_r[1][0]);
      // the words compared with the entry allocated in the last cycle
      if (u_dut.pending_alloc_r) begin
        a_pending_entry : assert ((u_dut.pending_entry_r & (u_dut.pending_entry_r - 1'b1)) == '0
                                  && (u_dut.pending_entry_r & ~u_dut.queued) == '0 && u_dut.pending_entry_r != '0);
        for (int entry = 0; entry < ENTRIES; entry++) begin
          for (int word = 0; word < PENDING_DEPTH; word++) begin
            if (u_dut.pending_entry_r[entry] && u_dut.pending_hit_r[word] && ram_word_valid[word])
              assert (ram_word[word].vpn == u_dut.key_r[entry].vpn && ram_word[word].ctx == u_dut.key_r[entry].ctx);
          end
        end
      end
    end
  end


  // BROADCASTS AND WALKS AGAIN
  // Every entry holds the one context and a 4 KiB result without fault, so a
  // broadcast covers it when it is a first-stage fence of its page, or of
  // every page, for ASID 0 or every ASID, or of an unknown kind. An entry is
  // walked again only after a covering broadcast since its walk-done or a
  // dropped fill, and an answer reaches the age limit only after the first.
  function automatic logic page_covered(hs_pkg::fence_t fence, logic [hs_pkg::VPN_W-1:0] vpn);
    case (fence.kind)
      hs_pkg::FENCE_SFENCE_VMA:
      return (!fence.has_asid || fence.asid == '0) &&
          (!fence.has_addr || hs_pkg::VPN_W'(fence.addr >> hs_pkg::PAGE_OFFSET_W) == vpn);
      hs_pkg::FENCE_HFENCE_VVMA, hs_pkg::FENCE_HFENCE_GVMA: return 1'b0;
      default: return 1'b1;
    endcase
  endfunction

  logic [ENTRIES-1:0] finished_r;  // walk done since the last walk request or free
  logic [ENTRIES-1:0] covered_r;  // a covering broadcast since the walk-done
  logic [ENTRIES-1:0] dropped_r;  // a dropped fill since the last walk request
  logic [ENTRIES-1:0] held_now;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      held_now[entry] = u_dut.state_r[entry] == 3'd4 || u_dut.state_r[entry] == 3'd5 || u_dut.state_r[entry] == 3'd6;
    end
  end

  always @(posedge i_clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      logic done_now;
      logic cover_now;
      done_now  = i_walk_done_valid && i_walk_done_entry == TRACKER_W'(entry);
      cover_now = i_inv_valid && page_covered(i_inv.fence, u_dut.key_r[entry].vpn);
      if (!i_rst_n) begin
        finished_r[entry] <= 1'b0;
        covered_r[entry]  <= 1'b0;
        dropped_r[entry]  <= 1'b0;
      end else if (done_now) begin
        finished_r[entry] <= 1'b1;
        covered_r[entry]  <= cover_now;
      end else if (walk_fire && walk_req.entry == TRACKER_W'(entry)) begin
        finished_r[entry] <= 1'b0;
        covered_r[entry]  <= 1'b0;
        dropped_r[entry]  <= 1'b0;
      end else if (report_now && report_entry == TRACKER_W'(entry) && !i_report_dropped && !u_dut.late_keep[entry]) begin
        finished_r[entry] <= 1'b0;
        covered_r[entry]  <= 1'b0;
      end else begin
        if (cover_now && finished_r[entry]) covered_r[entry] <= 1'b1;
        if (report_now && report_entry == TRACKER_W'(entry) && i_report_dropped) dropped_r[entry] <= 1'b1;
      end
    end
  end

  always @(posedge i_clk) begin
    if (SAFETY_CHECKS && i_rst_n) begin
      if (walk_fire && 32'(walk_req.entry) < ENTRIES && finished_r[walk_req.entry[0+:$clog2(ENTRIES)]]) begin
        a_walk_again_covered : assert (covered_r[walk_req.entry[0+:$clog2(ENTRIES)]] || dropped_r[walk_req.entry[0+:$clog2(ENTRIES)]]);
      end
      if (walk_ans_valid && 32'(walk_ans.entry) < ENTRIES && 32'(walk_ans.age) >= hs_pkg::ANSWER_AGE_LIMIT) begin
        a_offer_age_covered : assert (covered_r[walk_ans.entry[0+:$clog2(ENTRIES)]]);
      end
    end
  end

  // An answer held under the limit counts only the broadcasts the snoop has
  // not applied, and the snoop's pipeline agrees with the checker's coverage.
  always @(posedge i_clk) begin
    if (SAFETY_CHECKS && PLACE_CHECKS && i_rst_n && past_rst_n_r) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (u_dut.state_r[entry] == 3'd0) assert (!finished_r[entry] && !covered_r[entry]);
        if (u_dut.state_r[entry] == 3'd3) assert (!finished_r[entry] && !covered_r[entry]);
        if (u_dut.state_r[entry] == 3'd1 || u_dut.state_r[entry] == 3'd2)
          assert (!finished_r[entry] || covered_r[entry] || dropped_r[entry]);
        if (held_now[entry]) assert (finished_r[entry]);
        if (held_now[entry]) begin
          assert (u_dut.u_answer_age.u_snoop.level_r[entry] == hs_pkg::LEVEL_4K && !u_dut.u_answer_age.u_snoop.global_r[entry]
                  && !u_dut.u_answer_age.u_snoop.fault_r[entry]);
          if (u_dut.at_limit_r[entry]) assert (covered_r[entry]);
          else assert (32'(u_dut.age_r[entry]) == 32'(u_dut.u_answer_age.u_snoop.inv_valid_r)
                       + 32'(u_dut.u_answer_age.u_snoop.hit_r[entry]));
          if (u_dut.u_answer_age.u_snoop.inv_valid_r
              && page_covered(u_dut.u_answer_age.u_snoop.inv_r.fence, u_dut.key_r[entry].vpn))
            assert (covered_r[entry]);
          if (u_dut.u_answer_age.u_snoop.hit_r[entry] && u_dut.u_answer_age.u_snoop.covered_r[entry]) assert (covered_r[entry]);
        end
      end
      if (u_dut.answer_valid_r) a_answer_age_copy : assert (u_dut.answer_age_r == u_dut.age_r[u_dut.answer_entry_r]);
    end
  end

  // ANSWER BOUND
  // Under the bound task's environment every entry state has a longest stay,
  // so an entry has an upper bound on its cycles until free (its rank). Misses
  // in line take entries in order: the first two as the busy entries free, the
  // next two a whole entry life after the first two were allocated. A miss in
  // an entry is free with it. The age plus the remaining cycles of every miss
  // stays under the bound, which makes the bound itself inductive. The line and
  // ranks are written for two entries, two banks and two pending slots.
  localparam int unsigned RANK_W = 7;
  localparam int unsigned LINE = 6;  // pending head, next word, two RAM words, registered and compared miss
  localparam int unsigned FILL_RANK = REPORT_DELAY;
  localparam int unsigned OFFER_RANK = FILL_RANK + TAKE_WAIT + 1;
  localparam int unsigned DONE_RANK = OFFER_RANK + TAKE_WAIT + 1;  // picked while the offer ahead waits
  localparam int unsigned WALK_RANK = DONE_RANK + WALK_WAIT + 2;  // the other walk may end first
  localparam int unsigned REQUEST_RANK = WALK_RANK + 1;
  localparam int unsigned QUEUED_RANK = REQUEST_RANK + 1;
  localparam int unsigned LIFE = QUEUED_RANK + 1;  // allocate decision to a free entry
  localparam int unsigned INTAKE_CLOSED = 2;  // cycles a closed intake can stay closed
  localparam int unsigned OTHER_BANK = INTAKE_CLOSED + 1;  // the other bank's grant and the closing after it
  localparam int unsigned GRANT_TO_HEAD = 5;  // compare, decide, then the trip through the pending RAM
  localparam logic [RANK_W-1:0] RANK_MAX = '1;

  if (BOUNDED && (ENTRIES != 2 || NUM_BANKS != 2 || PENDING_DEPTH != 2)) begin : g_bound_size
    $error("hs_miss_tracker_formal: the answer bound invariants need two entries, banks and pending slots");
  end

  logic [ENTRIES-1:0][2:0]          state_time_r;  // cycles in the current state
  logic [ENTRIES-1:0]               reoffer_r;  // done again after a fill report, for late waiters
  logic [ENTRIES-1:0][1:0]          fill_stage;
  logic [ENTRIES-1:0][RANK_W-1:0]   entry_rank;
  logic [RANK_W-1:0]                rank_low;
  logic [RANK_W-1:0]                rank_high;
  logic [LINE-1:0]                  line_valid;
  logic [LINE-1:0][RANK_W-1:0]      line_alloc;  // cycles until the miss is allocated, at most
  logic [3:0]                       line_count;
  int unsigned                      intake_fill;
  int unsigned                      intake_closing;
  logic [NUM_BANKS-1:0][RANK_W-1:0] grant_rank;  // cycles until the bank's offer is taken
  logic [NUM_BANKS-1:0][RANK_W-1:0] offer_alloc;
  logic [SLOTS-1:0][RANK_W-1:0]     slot_rank;  // cycles the slot stays busy after this one

  always @(posedge i_clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (!i_rst_n || u_dut.state_nxt[entry] != u_dut.state_r[entry]) state_time_r[entry] <= '0;
      else if (state_time_r[entry] != '1) state_time_r[entry] <= state_time_r[entry] + 1'b1;
      if (!i_rst_n || u_dut.state_nxt[entry] != 3'd4) reoffer_r[entry] <= 1'b0;
      else if (u_dut.state_r[entry] == 3'd6) reoffer_r[entry] <= 1'b1;
    end
  end

  function automatic logic [RANK_W-1:0] rank_max(logic [RANK_W-1:0] first, logic [RANK_W-1:0] second);
    return (first > second) ? first : second;
  endfunction

  // the entry that the next miss in line gets, with some misses ahead
  function automatic logic [RANK_W-1:0] entry_turn(logic [3:0] ahead, logic [RANK_W-1:0] low, logic [RANK_W-1:0] high,
                                                   logic [3:0][RANK_W-1:0] taken);
    case (ahead)
      4'd0: return low;
      4'd1: return high;
      4'd2: return taken[0] + RANK_W'(LIFE);
      4'd3: return taken[1] + RANK_W'(LIFE);
      4'd4: return taken[2] + RANK_W'(LIFE);
      default: return RANK_MAX;
    endcase
  endfunction

  // cycles a place needs to become the pending head
  function automatic logic [RANK_W-1:0] head_trip(int place);
    case (place)
      0: return RANK_W'(0);
      1: return RANK_W'(1);
      2: return RANK_W'(2);
      5: return RANK_W'(4);
      default: return RANK_W'(3);
    endcase
  endfunction

  // cycles until a done entry is fetched into the answer register, at most
  function automatic logic [RANK_W-1:0] done_wait(logic picked, logic offer, logic [2:0] offer_age);
    if (picked) return offer ? RANK_W'(TAKE_WAIT) - RANK_W'(offer_age) : '0;
    // Picked in the next cycle, or after the other done entry is fetched now
    // and its offer taken.
    if (offer) return (RANK_W'(offer_age) < RANK_W'(TAKE_WAIT)) ? RANK_W'(TAKE_WAIT) - RANK_W'(offer_age) : RANK_W'(1);
    return RANK_W'(TAKE_WAIT + 1);
  endfunction

  // ENTRY RANKS
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      fill_stage[entry] = '0;
      for (int stage = 0; stage < REPORT_DELAY; stage++) begin
        if (report_pipe_r[stage] && 32'(report_entry_r[stage]) == entry) fill_stage[entry] = 2'(stage);
      end
      case (u_dut.state_r[entry])
        3'd1: entry_rank[entry] = RANK_W'(QUEUED_RANK);
        3'd2: entry_rank[entry] = RANK_W'(REQUEST_RANK);
        3'd3: entry_rank[entry] = RANK_W'(WALK_RANK) - RANK_W'(walk_age_r[entry]);
        3'd4: entry_rank[entry] = RANK_W'(OFFER_RANK + 1) + done_wait(u_dut.answer_pick[entry], u_dut.answer_valid_r, offer_age_r);
        3'd5: entry_rank[entry] = RANK_W'(OFFER_RANK) - RANK_W'(offer_age_r);
        3'd6: entry_rank[entry] = RANK_W'(FILL_RANK) - RANK_W'(fill_stage[entry])
                                  + ((u_dut.late_r[entry] != '0 || (u_dut.take_entry_r[entry] && u_dut.take_late_r != '0))
                                     ? RANK_W'(DONE_RANK + 1) : '0);
        default: entry_rank[entry] = '0;
      endcase
    end
    rank_low  = (entry_rank[0] < entry_rank[1]) ? entry_rank[0] : entry_rank[1];
    rank_high = rank_max(entry_rank[0], entry_rank[1]);
  end

  // LINE RANKS
  always_comb begin
    logic [3:0][RANK_W-1:0] taken;
    logic [RANK_W-1:0]      last;
    logic [RANK_W-1:0]      turn;
    logic [3:0]             ahead;

    // Words that joined an entry keep their places in the FIFO but take no
    // entry.
    line_valid[0] = head_live;
    line_valid[1] = next_live;
    line_valid[2] = u_dut.u_pending.count_r != '0;
    line_valid[3] = 32'(u_dut.u_pending.count_r) > 1;
    line_valid[4] = u_dut.new_valid_r;
    line_valid[5] = u_dut.compare_valid_r;

    taken = '0;
    last  = '0;
    ahead = '0;
    for (int place = 0; place < LINE; place++) begin
      turn = entry_turn(ahead, rank_low, rank_high, taken);
      line_alloc[place] = rank_max(turn, head_trip(place));
      if (ahead != '0) line_alloc[place] = rank_max(line_alloc[place], last + 1'b1);
      // With nothing ahead and an entry free, the registered miss is allocated
      // now and the compared one in the next cycle, without the pending RAM.
      if (place == 4 && ahead == '0 && turn == '0) line_alloc[place] = '0;
      if (place == 5 && turn <= RANK_W'(1) && (ahead == '0 || (ahead == 4'd1 && line_valid[4] && line_alloc[4] == '0)))
        line_alloc[place] = RANK_W'(1);
      if (line_valid[place]) begin
        taken[ahead[1:0]] = line_alloc[place];
        last  = line_alloc[place];
        ahead = ahead + 1'b1;
      end
    end
    line_count = ahead;

    // A bank offer waits out a closed intake and, when the other bank comes
    // first, one grant of that bank and the closing after it. It then follows
    // the line, behind the other bank's miss if that one may still go first.
    intake_fill = 32'(u_dut.u_pending.count_r) + 32'(u_dut.compare_valid_r) + 32'(u_dut.new_valid_r);
    intake_closing = (intake_fill < PENDING_DEPTH) ? 0 :
        (intake_fill > PENDING_DEPTH || u_dut.u_pending.count_r == '0) ? INTAKE_CLOSED : 1;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      logic [3:0] queued_ahead;
      logic       other_first;
      other_first = (bank == 0) ? u_dut.u_bank_rr.above_mask_r[1] : !u_dut.u_bank_rr.above_mask_r[1];
      grant_rank[bank] = RANK_W'(intake_closing) + (other_first ? RANK_W'(OTHER_BANK) : '0);
      queued_ahead = line_count;
      if (other_first && (bank_offer[1-bank] || busy_slots < CAPACITY)) queued_ahead = queued_ahead + 1'b1;
      offer_alloc[bank] = rank_max(entry_turn(queued_ahead, rank_low, rank_high, taken), grant_rank[bank] + RANK_W'(GRANT_TO_HEAD));
      if (line_count != '0) offer_alloc[bank] = rank_max(offer_alloc[bank], last + (other_first ? RANK_W'(2) : RANK_W'(1)));
    end
  end

  // MISS RANKS
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_rank[slot] = RANK_MAX;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        // A late waiter gets the offer after the fill report, an answered
        // miss is done with the report itself.
        if (slot_place[slot][4+PENDING_DEPTH+entry]) slot_rank[slot] = entry_rank[entry] - 1'b1;
        if (slot_r[slot] == SLOT_ANSWERED && 32'(slot_entry_r[slot]) == entry)
          slot_rank[slot] = RANK_W'(FILL_RANK) - RANK_W'(fill_stage[entry]) - 1'b1;
      end
      if (slot_place[slot][2]) slot_rank[slot] = line_alloc[0] + RANK_W'(LIFE - 1);
      if (slot_place[slot][3]) slot_rank[slot] = line_alloc[1] + RANK_W'(LIFE - 1);
      for (int word = 0; word < PENDING_DEPTH; word++) begin
        if (slot_place[slot][4+word])
          slot_rank[slot] = (ram_word_first[word] ? line_alloc[2] : line_alloc[3]) + RANK_W'(LIFE - 1);
      end
      if (slot_place[slot][1]) slot_rank[slot] = line_alloc[4] + RANK_W'(LIFE - 1);
      if (slot_place[slot][0]) slot_rank[slot] = line_alloc[5] + RANK_W'(LIFE - 1);
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (bank_offer[bank] && names_slot(1'b1, miss_q[bank].port, miss_q[bank].miss.mshr, slot))
          slot_rank[slot] = offer_alloc[bank] + RANK_W'(LIFE - 1);
      end
    end
  end

  // BOUND INVARIANTS
  always @(posedge i_clk) begin
    if (BOUNDED && PLACE_CHECKS && i_rst_n) begin
      // no broadcast, so no answer ages
      a_bound_quiet : assert (u_dut.age_r == '0 && u_dut.at_limit_r == '0 && u_dut.u_answer_age.near_limit_r == '0
                              && u_dut.u_answer_age.u_snoop.inv_valid_r == 1'b0 && u_dut.u_answer_age.u_snoop.hit_r == '0
                              && (!u_dut.answer_valid_r || u_dut.answer_age_r == '0));
      a_bound_bank_turn : assert (u_dut.u_bank_rr.above_mask_r[0] == 1'b0);
      a_bound_queued : assert ((u_dut.queued & (u_dut.queued - 1'b1)) == '0);
      // Two entries are done only with no answer on offer.
      if (u_dut.answer_valid_r) a_bound_done : assert ((u_dut.done & (u_dut.done - 1'b1)) == '0);
      a_bound_offer_age : assert (!walk_ans_valid || 32'(offer_age_r) <= TAKE_WAIT);
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (u_dut.state_r[entry] == 3'd1 || u_dut.state_r[entry] == 3'd2) assert (state_time_r[entry] == '0);
        if (u_dut.state_r[entry] == 3'd3) begin
          assert (32'(walk_age_r[entry]) <= WALK_WAIT + 1);
          for (int other = 0; other < ENTRIES; other++) begin
            if (other != entry && walking_r[other]) begin
              assert (walk_age_r[entry] != walk_age_r[other] && 32'(walk_age_r[entry]) <= WALK_WAIT);
            end
          end
        end
        // A done entry is the answer pick and leaves with the offer ahead of
        // it. An answer offered again is picked a cycle after it is done, and
        // of two done entries one is fetched first.
        if (u_dut.state_r[entry] == 3'd4 && !u_dut.answer_pick[entry]) begin
          if (u_dut.answer_valid_r) assert (reoffer_r[entry] && state_time_r[entry] == '0);
          else assert ((reoffer_r[entry] && state_time_r[entry] == '0) || u_dut.answer_pick != '0);
        end
        if (reoffer_r[entry]) assert (u_dut.state_r[entry] == 3'd4);
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_r[slot] != SLOT_FREE) assert (32'(slot_age_r[slot]) + 32'(slot_rank[slot]) < BOUND);
      end
    end
  end

  // COVER
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      c_two_waiters : cover (take && (walk_ans.waiters.valid & (walk_ans.waiters.valid - 1'b1)) != '0);
      c_pending_used : cover (u_dut.u_pending.i_push);
      c_dropped_again : cover (report_now && i_report_dropped);
    end
  end

endmodule
