// Whole-block answer proof on abstract units that keep only their proved contracts.
module hs_tlb_compose_formal #(
    parameter  int unsigned NUM_PORTS = 4,
    parameter  int unsigned NUM_BANKS = 2,
    parameter  int unsigned MSHRS     = 1,
    parameter  int unsigned CREDITS   = 4,
    parameter  int unsigned TAGS      = 2,
    parameter  bit          KEEP_ALL  = 1'b0,  // no fill is dropped at a bank or an L1
    parameter  int unsigned CAPACITY  = 4,     // tracker entries and pending slots
    parameter  bit          IN_ORDER  = 1'b0,  // a port's requests are granted in queue order
    localparam int unsigned PAGE_BITS = 2,  // the low bit names the bank
    localparam int unsigned MISSES    = NUM_PORTS * MSHRS,
    localparam int unsigned PORT_BITS = $clog2(NUM_PORTS),
    localparam int unsigned TAG_BITS  = $clog2(TAGS),
    localparam int unsigned MISS_BITS = (MISSES > 1) ? $clog2(MISSES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // free inputs, one per abstract event
    input logic [NUM_PORTS-1:0]                 i_accept,
    input logic [NUM_PORTS-1:0][PAGE_BITS-1:0]  i_accept_page,
    input logic [NUM_PORTS-1:0]                 i_local,  // the L1 settles the lookup alone
    input logic [NUM_PORTS-1:0]                 i_answer,
    input logic [NUM_PORTS-1:0][TAG_BITS-1:0]   i_answer_tag,
    input logic [  MISSES-1:0]                  i_send,
    input logic [  MISSES-1:0][PAGE_BITS-1:0]   i_send_page,
    input logic [  MISSES-1:0]                  i_grant,
    input logic [  MISSES-1:0]                  i_bank_hit,
    input logic [  MISSES-1:0]                  i_bank_miss,
    input logic                                 i_place,
    input logic [PAGE_BITS-1:0]                 i_place_page,
    input logic [  MISSES-1:0]                  i_place_waiters,
    input logic                                 i_dropped,
    input logic                                 i_l1_drop  // a broadcast covers the fill at the L1
);

  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);
  localparam int unsigned REPORT_DELAY = 2;  // a fill at the bank input is reported two cycles later

  typedef enum logic [3:0] {
    MISS_NONE,      // MSHR free
    MISS_SCHED,     // in the scheduler's port queue
    MISS_BANK,      // at the bank input
    MISS_COMPARE,   // in the bank's compare stage
    MISS_QUEUED,    // in the bank's miss queue
    MISS_TRACKER,   // held by the tracker
    MISS_PLACED,    // named by a walk answer on its way through a bank
    MISS_NETWORK,   // answered by a bank, in the response network
    MISS_AT_L1      // fill at the L1 in this cycle
  } miss_state_e;

  logic start_r = 1'b1;

  always @(posedge i_clk) start_r <= 1'b0;

  always_comb begin
    if (start_r) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // MISS STATES
  // One per L1 MSHR. The value bit is set while every translation that
  // carries this miss's answer equals the page table's.
  miss_state_e [MISSES-1:0]                state_r;
  logic        [MISSES-1:0][PAGE_BITS-1:0] page_r;
  logic        [MISSES-1:0]                value_ok_r;
  logic        [MISSES-1:0]                fill_now;
  logic        [MISSES-1:0]                fill_ok;
  logic [NUM_PORTS-1:0][CREDIT_W-1:0]      credits_r;

  function automatic int unsigned port_of(int unsigned miss);
    return miss / MSHRS;
  endfunction

  // L1 CONTRACT
  // Proved by formal:l1_tlb-prove. A lookup is settled alone, or waits for
  // the port's miss on its page. A miss goes out only for a free MSHR and
  // with a credit. Answers name outstanding tags, once, with the value of
  // the fill or of an entry that a fill wrote.
  logic [NUM_PORTS-1:0][TAGS-1:0]                outstanding_r;
  logic [NUM_PORTS-1:0][TAGS-1:0]                waits_r;  // waits for a fill of its page
  logic [NUM_PORTS-1:0][TAGS-1:0][PAGE_BITS-1:0] tag_page_r;
  logic [NUM_PORTS-1:0][TAGS-1:0]                tag_value_ok_r;
  logic [NUM_PORTS-1:0][TAG_BITS-1:0]            free_tag;
  logic [NUM_PORTS-1:0]                          has_free_tag;
  logic [NUM_PORTS-1:0]                          entries_ok_r;  // every fill the L1 kept was correct

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      free_tag[port]     = '0;
      has_free_tag[port] = 1'b0;
      for (int tag = TAGS - 1; tag >= 0; tag--) begin
        if (!outstanding_r[port][tag]) begin
          free_tag[port]     = TAG_BITS'(tag);
          has_free_tag[port] = 1'b1;
        end
      end
      if (i_accept[port]) assume (has_free_tag[port]);
      if (i_answer[port]) assume (outstanding_r[port][i_answer_tag[port]] && !waits_r[port][i_answer_tag[port]]);
    end
    for (int miss = 0; miss < MISSES; miss++) begin
      if (i_send[miss]) begin
        assume (state_r[miss] == MISS_NONE && credits_r[port_of(miss)] != '0);
        for (int other = 0; other < MISSES; other++) begin
          if (other != miss && port_of(other) == port_of(miss) && state_r[other] != MISS_NONE) begin
            assume (page_r[other] != i_send_page[miss]);
          end
        end
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      assume ((i_send[port*MSHRS+:MSHRS] & (i_send[port*MSHRS+:MSHRS] - 1'b1)) == '0);
    end
    if (KEEP_ALL) assume (!i_dropped && !i_l1_drop);
  end

  // SCHEDULER CONTRACT
  // Proved by formal:sched-credits and sched-slots: a queued request is
  // granted at most once, to its own bank, one per port and cycle, with a
  // credit back in the grant cycle, and no port named by the fill at a bank
  // input gets a lookup in that cycle. A walk answer is placed unchanged
  // (o_fill is a register of the answer taken).
  logic [NUM_PORTS-1:0]           port_granted;
  logic [MISSES-1:0][MISSES-1:0]  older_r;  // queued ahead of the miss, same port

  always_comb begin
    port_granted = '0;
    for (int miss = 0; miss < MISSES; miss++) begin
      if (i_grant[miss]) begin
        assume (state_r[miss] == MISS_SCHED && !port_granted[port_of(miss)]);
        port_granted[port_of(miss)] = 1'b1;
        for (int other = 0; other < MISSES; other++) begin
          if (IN_ORDER && older_r[miss][other]) assume (state_r[other] != MISS_SCHED);
        end
      end
    end
    for (int miss = 0; miss < MISSES; miss++) begin
      if (i_place_waiters[miss]) assume (!port_granted[port_of(miss)]);
    end
  end

  // BANK CONTRACT
  // Proved by formal:l2_bank-prove: a lookup at the bank input in cycle N
  // is answered in cycle N+2 with its page's translation, or goes to the
  // miss queue and is taken by the tracker once. A fill is reported two
  // cycles after it and answers exactly its waiters in that cycle, with its
  // own result, unless it is dropped.
  always_comb begin
    for (int miss = 0; miss < MISSES; miss++) begin
      if (i_bank_hit[miss]) assume (state_r[miss] == MISS_COMPARE);
      if (i_bank_miss[miss]) assume (state_r[miss] == MISS_QUEUED);
    end
  end

  // TRACKER AND WALKER CONTRACTS
  // Proved by formal:miss_tracker-prove, tracker_value-prove and
  // walker_pool-prove: a walk answer names only misses that the tracker
  // holds, on its page, never an empty set, and carries the walk's result,
  // which is the page table's translation of the page. A dropped fill
  // leaves its waiters with the tracker.
  logic [REPORT_DELAY-1:0]             report_pipe_r;
  logic [REPORT_DELAY-1:0][MISSES-1:0] report_waiters_r;
  logic                                report_now;
  logic [MISSES-1:0]                   report_waiters;

  assign report_now     = report_pipe_r[REPORT_DELAY-1];
  assign report_waiters = report_waiters_r[REPORT_DELAY-1];

  always_comb begin
    if (i_place) begin
      assume (i_place_waiters != '0);
      for (int miss = 0; miss < MISSES; miss++) begin
        if (i_place_waiters[miss]) assume (state_r[miss] == MISS_TRACKER && page_r[miss] == i_place_page);
      end
    end else begin
      assume (i_place_waiters == '0);
    end
  end

  // RESPONSE NETWORK CONTRACT
  // Proved by formal:resp_net-prove: a bank answer reaches exactly its
  // waiters one cycle later with its own MSHR and result.
  logic [MISSES-1:0] network_ok_r;

  // STATE UPDATE
  always @(posedge i_clk) begin
    for (int miss = 0; miss < MISSES; miss++) begin
      for (int other = 0; other < MISSES; other++) begin
        if (i_send[miss]) begin
          older_r[miss][other] <= other != miss && port_of(other) == port_of(miss) && state_r[other] == MISS_SCHED;
        end else if (i_send[other]) begin
          older_r[miss][other] <= 1'b0;
        end
      end
    end
    if (!i_rst_n) begin
      state_r       <= '{default: MISS_NONE};
      report_pipe_r <= '0;
      for (int port = 0; port < NUM_PORTS; port++) credits_r[port] <= CREDIT_W'(CREDITS);
    end else begin
      report_pipe_r    <= {report_pipe_r[REPORT_DELAY-2:0], i_place};
      report_waiters_r <= {report_waiters_r[REPORT_DELAY-2:0], i_place_waiters};
      for (int port = 0; port < NUM_PORTS; port++) begin
        credits_r[port] <= credits_r[port] - CREDIT_W'(i_send[port*MSHRS+:MSHRS] != '0)
            + CREDIT_W'(i_grant[port*MSHRS+:MSHRS] != '0);
      end
      for (int miss = 0; miss < MISSES; miss++) begin
        case (state_r[miss])
          MISS_NONE: begin
            if (i_send[miss]) begin
              state_r[miss] <= MISS_SCHED;
              page_r[miss]  <= i_send_page[miss];
            end
          end
          MISS_SCHED: if (i_grant[miss]) state_r[miss] <= MISS_BANK;
          MISS_BANK: state_r[miss] <= MISS_COMPARE;
          MISS_COMPARE: begin
            state_r[miss]      <= i_bank_hit[miss] ? MISS_NETWORK : MISS_QUEUED;
            network_ok_r[miss] <= 1'b1;  // a hit answer carries the page's translation
          end
          MISS_QUEUED: if (i_bank_miss[miss]) state_r[miss] <= MISS_TRACKER;
          MISS_TRACKER: begin
            if (i_place && i_place_waiters[miss]) begin
              state_r[miss]    <= MISS_PLACED;
              value_ok_r[miss] <= 1'b1;  // the walk's result, carried unchanged
            end
          end
          MISS_PLACED: begin
            if (report_now && report_waiters[miss]) begin
              state_r[miss]      <= i_dropped ? MISS_TRACKER : MISS_NETWORK;
              network_ok_r[miss] <= value_ok_r[miss];
            end
          end
          MISS_NETWORK: state_r[miss] <= MISS_AT_L1;
          MISS_AT_L1: state_r[miss] <= MISS_NONE;
          default: ;
        endcase
      end
    end
  end

  always_comb begin
    for (int miss = 0; miss < MISSES; miss++) begin
      fill_now[miss] = state_r[miss] == MISS_AT_L1;
      fill_ok[miss]  = network_ok_r[miss];
    end
  end

  // L1 LOOKUPS
  // A lookup that is not settled alone waits for the fill of its page at an
  // MSHR of its port. A fill answers the lookups waiting on its page, or is
  // dropped by a broadcast and sent again, which the L1 contract covers by
  // sending the miss again from a free MSHR.
  always @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!i_rst_n) begin
        outstanding_r[port] <= '0;
        entries_ok_r[port]  <= 1'b1;
      end else begin
        for (int miss = port * MSHRS; miss < (port + 1) * MSHRS; miss++) begin
          if (fill_now[miss] && !i_l1_drop) begin
            entries_ok_r[port] <= entries_ok_r[port] && fill_ok[miss];
            for (int tag = 0; tag < TAGS; tag++) begin
              if (outstanding_r[port][tag] && waits_r[port][tag] && tag_page_r[port][tag] == page_r[miss]) begin
                waits_r[port][tag]        <= 1'b0;
                tag_value_ok_r[port][tag] <= fill_ok[miss];
              end
            end
          end
        end
        if (i_answer[port]) outstanding_r[port][i_answer_tag[port]] <= 1'b0;
        if (i_accept[port]) begin
          outstanding_r[port][free_tag[port]]  <= 1'b1;
          waits_r[port][free_tag[port]]        <= !i_local[port];
          tag_page_r[port][free_tag[port]]     <= i_accept_page[port];
          tag_value_ok_r[port][free_tag[port]] <= entries_ok_r[port];
        end
      end
    end
  end

  // ANSWERS NAMING A WAITING PORT
  // For each miss in the scheduler, the placed walk answers that name its
  // port since it entered the queue. The scheduler's grant bound assumes at
  // most MSHRS - 1 of them.
  localparam int unsigned NAMED_W = 3;

  logic [MISSES-1:0][NAMED_W-1:0] named_r;
  logic [NUM_PORTS-1:0]           place_names;

  always_comb begin
    place_names = '0;
    for (int miss = 0; miss < MISSES; miss++) begin
      if (i_place_waiters[miss]) place_names[port_of(miss)] = 1'b1;
    end
  end

  always @(posedge i_clk) begin
    for (int miss = 0; miss < MISSES; miss++) begin
      if (!i_rst_n || state_r[miss] != MISS_SCHED) named_r[miss] <= '0;
      else if (place_names[port_of(miss)] && named_r[miss] != '1) named_r[miss] <= named_r[miss] + 1'b1;
    end
  end

  // PROPERTIES
  // Assumptions of each unit proof that its neighbours must keep:
  // * L1: a fill reaches an MSHR only while its miss is out, once, with the
  //   page table's translation, and the credit of a miss is back before its
  //   fill (formal:l1_tlb-prove)
  // * bank: a lookup only from a port with no other miss at the bank or
  //   beyond at one MSHR, and a fill's waiters held by the tracker for its
  //   page (formal:l2_bank-prove)
  // * tracker: never more misses than entries and pending slots, and a bank
  //   offers no second miss of one MSHR (formal:miss_tracker-prove)
  // * response network: at most one bank answer per port per cycle
  //   (formal:resp_net-prove)
  // And the block's own: every answer names an outstanding lookup and
  // carries the page table's translation.
  logic [NUM_PORTS-1:0][1:0] port_answers;
  int unsigned               held;

  always_comb begin
    held = 0;
    for (int port = 0; port < NUM_PORTS; port++) port_answers[port] = '0;
    for (int miss = 0; miss < MISSES; miss++) begin
      held = held + 32'(state_r[miss] == MISS_TRACKER || state_r[miss] == MISS_PLACED);
      if (state_r[miss] == MISS_NETWORK) port_answers[port_of(miss)] = port_answers[port_of(miss)] + 1'b1;
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n && !start_r) begin
      for (int miss = 0; miss < MISSES; miss++) begin
        if (fill_now[miss]) assert (fill_ok[miss]);
        if (state_r[miss] == MISS_BANK) begin
          for (int other = 0; other < MISSES; other++) begin
            if (other != miss && port_of(other) == port_of(miss) && MSHRS == 1) assert (state_r[other] == MISS_NONE);
          end
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        assert (port_answers[port] <= 1);
        assert (credits_r[port] <= CREDIT_W'(CREDITS));
        if (i_answer[port]) assert (tag_value_ok_r[port][i_answer_tag[port]]);
      end
      assert (held <= CAPACITY);
      for (int miss = 0; miss < MISSES; miss++) begin
        if (MSHRS == 1 || (KEEP_ALL && IN_ORDER)) assert (32'(named_r[miss]) <= MSHRS - 1);
      end
    end
  end

  // COVER
  logic [MISSES-1:0] named_more;

  always_comb begin
    for (int miss = 0; miss < MISSES; miss++) named_more[miss] = 32'(named_r[miss]) > MSHRS - 1;
  end

  always @(posedge i_clk) begin
    if (i_rst_n && !start_r) begin
      c_answer_after_walk : cover (i_answer[0] && tag_value_ok_r[0][i_answer_tag[0]] && state_r[0] == MISS_NONE
          && $past(state_r[0]) == MISS_AT_L1);
      c_named_more : cover (|named_more);
    end
  end

endmodule
