// Formal harness of the request scheduler at four ports and two banks.
module hs_sched_formal
  import hs_pkg::miss_req_t, hs_pkg::bank_req_t, hs_pkg::walk_ans_t, hs_pkg::PORT_W;
#(
    parameter int unsigned NUM_PORTS   = 4,
    parameter int unsigned NUM_BANKS   = 2,
    parameter int unsigned QUEUE_DEPTH = 4,
    parameter int unsigned BOUND       = 64,
    parameter int unsigned CHECK       = 0,  // 0 slot rules, 1 credits and grant once, 2 grant bound, 3 oldest urgent, 4 urgent rule
    parameter int unsigned PORT_MISSES = QUEUE_DEPTH,  // misses an L1 can have out, its MSHRs
    parameter int unsigned CLOSED_RUN  = 1,  // longest run of closed slots in the grant bound task
    parameter int unsigned SLOT_GAP    = 5,  // longest wait for a lookup at the followed bank, in cycles
    parameter int unsigned SETTLE      = 2,  // cycles after turning urgent before the lists rank it
    localparam int unsigned BANK_W     = $clog2(NUM_BANKS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // free inputs
    input logic [NUM_PORTS-1:0]             i_miss_valid,
    input logic [NUM_PORTS-1:0][BANK_W-1:0] i_miss_bank,
    input logic [NUM_PORTS-1:0]             i_miss_prefetch,
    input logic [NUM_PORTS-1:0]             i_miss_mark,
    input logic [NUM_BANKS-1:0]             i_slot_open_next,
    input logic                             i_walk_ans_valid,
    input logic [BANK_W-1:0]                i_walk_ans_bank,
    input logic [NUM_PORTS-1:0]             i_walk_ans_waiters,
    input logic                             i_watch  // picks the request that is followed
);

  localparam int unsigned CREDIT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned AGE_W = $clog2(BOUND + 2);
  localparam int unsigned MARK = BANK_W;  // VPN bit that marks the followed request
  localparam int unsigned WAIT_W = $clog2(64 + 1);  // the scheduler's wait counter, sized for its own bound
  localparam logic [WAIT_W-1:0] WAIT_MAX = '1;

  miss_req_t [NUM_PORTS-1:0] miss;
  walk_ans_t                 walk_ans;
  logic      [NUM_PORTS-1:0] miss_credit;
  logic      [NUM_BANKS-1:0] lookup_valid;
  bank_req_t [NUM_BANKS-1:0] lookup;
  logic                      walk_ans_ready;
  logic      [NUM_BANKS-1:0] fill_valid;
  walk_ans_t                 fill;

  hs_sched #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_BANKS  (NUM_BANKS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_miss_valid    (i_miss_valid),
      .i_miss          (miss),
      .o_miss_credit   (miss_credit),
      .i_slot_open_next(i_slot_open_next),
      .o_lookup_valid  (lookup_valid),
      .o_lookup        (lookup),
      .i_walk_ans_valid(i_walk_ans_valid),
      .o_walk_ans_ready(walk_ans_ready),
      .i_walk_ans      (walk_ans),
      .o_fill_valid    (fill_valid),
      .o_fill          (fill)
  );

  // RESET AT THE START
  // Reset may come back at any later cycle, in the middle of traffic.
  logic start_r = 1'b1;

  always @(posedge i_clk) start_r <= 1'b0;

  always_comb begin
    if (start_r) assume (!i_rst_n);
  end

  // L1 CREDITS
  // Each L1 starts with a full queue's worth of credits and spends one per miss.
  logic [NUM_PORTS-1:0][CREDIT_W-1:0] credits_r;

  always @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!i_rst_n) credits_r[port] <= CREDIT_W'(QUEUE_DEPTH);
      else credits_r[port] <= credits_r[port] - CREDIT_W'(i_miss_valid[port]) + CREDIT_W'(miss_credit[port]);
    end
  end

  // MISS TRAFFIC
  // Fields that no property reads are tied to zero, which keeps the solver's
  // state small. The bank bit and the prefetch hint stay free.
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      miss[port]                      = '0;
      miss[port].vpn[BANK_W-1:0]      = i_miss_bank[port];
      miss[port].vpn[MARK]            = i_miss_mark[port];
      miss[port].prefetch             = i_miss_prefetch[port];
      if (i_miss_valid[port]) assume (credits_r[port] > CREDIT_W'(QUEUE_DEPTH - PORT_MISSES));
    end
  end

  // FOLLOWED REQUEST
  // Exactly one request after each reset may carry the mark, chosen freely.
  logic                  watch_taken_r;  // the marked request has been sent
  logic                  watch_granted_r;
  logic [    PORT_W-1:0] watch_port_r;
  logic [  BANK_W-1:0]   watch_bank_r;
  logic                  watch_prefetch_r;
  logic [   AGE_W-1:0]   watch_age_r;
  logic [NUM_PORTS-1:0]  marked;
  logic [NUM_BANKS-1:0]  marked_lookup;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      marked[port] = i_miss_valid[port] && i_miss_mark[port];
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      marked_lookup[bank] = lookup_valid[bank] && lookup[bank].miss.vpn[MARK];
    end
    assume ((marked & (marked - 1'b1)) == '0);
    if (|marked) assume (i_watch && !watch_taken_r && i_rst_n);
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_taken_r   <= 1'b0;
      watch_granted_r <= 1'b0;
      watch_age_r     <= '0;
    end else begin
      if (|marked) begin
        watch_taken_r <= 1'b1;
        watch_age_r   <= AGE_W'(1);
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (marked[port]) begin
            watch_port_r     <= PORT_W'(port);
            watch_bank_r     <= i_miss_bank[port];
            watch_prefetch_r <= i_miss_prefetch[port];
          end
        end
      end else if (watch_taken_r && !watch_granted_r && watch_age_r != '1) begin
        watch_age_r <= watch_age_r + 1'b1;
      end
      if (|marked_lookup) watch_granted_r <= 1'b1;
    end
  end

  // WALK ANSWERS
  // The tracker holds an answer until taken, and only its waiters may grow.
  logic                 walk_hold_q;
  logic [BANK_W-1:0]    walk_bank_q;
  logic [NUM_PORTS-1:0] walk_waiters_q;

  always_comb begin
    walk_ans                                    = '0;
    walk_ans.tag.vpn[BANK_W-1:0]                = i_walk_ans_bank;
    walk_ans.bank                               = hs_pkg::NUM_BANKS'(1) << i_walk_ans_bank;
    walk_ans.waiters.valid[NUM_PORTS-1:0]       = i_walk_ans_waiters;
  end

  always @(posedge i_clk) begin
    walk_hold_q    <= i_rst_n && i_walk_ans_valid && !walk_ans_ready;
    walk_bank_q    <= i_walk_ans_bank;
    walk_waiters_q <= i_walk_ans_waiters;
  end

  // the tracker's answer valid is low in reset, and the ready carries no reset term
  always_comb begin
    if (!i_rst_n) assume (!i_walk_ans_valid);
    if (i_rst_n && walk_hold_q) begin
      assume (i_walk_ans_valid && i_walk_ans_bank == walk_bank_q);
      assume ((i_walk_ans_waiters & walk_waiters_q) == walk_waiters_q);
    end
  end

  // CONDITION OF THE OLDEST-REQUEST TASK
  // Reset is asserted in the first cycle and may return at any later cycle.
  // An L1 sends a miss only while it holds a credit. The tracker keeps an
  // offered answer until it is taken, with its bank unchanged and its
  // waiters only growing. For the oldest-request task no bank closes its
  // slot in two cycles in a row, no walk answer is offered in the
  // ANSWER_GAP - 1 cycles after one is placed, and while the followed
  // request waits at most QUEUE_DEPTH - 1 placed walk answers name its port.
  // Only the bank bits, the mark and the prefetch hint of a miss and the
  // bank and waiters of an answer are free, the other fields are zero.
  localparam int unsigned ANSWER_GAP = 8;

  logic [NUM_BANKS-1:0] slot_open_r;
  logic [CREDIT_W-1:0]  watch_answers_r;
  logic                 watch_waiting;
  logic [2:0]           answer_gap_r;  // cycles left before the next answer

  assign watch_waiting = watch_taken_r && !watch_granted_r;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_open_r     <= '1;
      watch_answers_r <= '0;
      answer_gap_r    <= '0;
    end else begin
      slot_open_r <= i_slot_open_next;
      if (walk_ans_ready) answer_gap_r <= 3'(ANSWER_GAP - 1);
      else if (answer_gap_r != '0) answer_gap_r <= answer_gap_r - 1'b1;
      if (!watch_waiting) watch_answers_r <= '0;
      else if (walk_ans_ready && i_walk_ans_waiters[watch_port_r]) watch_answers_r <= watch_answers_r + 1'b1;
    end
  end

  always_comb begin
    if (CHECK == 3 && i_rst_n) begin
      assume ((i_slot_open_next | slot_open_r) == '1);
      if (answer_gap_r != '0) assume (!i_walk_ans_valid);
      if (watch_waiting && watch_answers_r == CREDIT_W'(QUEUE_DEPTH - 1)) begin
        assume (!(walk_ans_ready && i_walk_ans_waiters[watch_port_r]));
      end
    end
  end

  // PAST VALUES
  logic                 past_rst_n_r = 1'b0;
  logic [NUM_BANKS-1:0] slot_seen_r;  // the offers as the scheduler registers them
  logic [NUM_BANKS-1:0] slot_open_q;

  always @(posedge i_clk) begin
    past_rst_n_r <= i_rst_n;
    slot_seen_r  <= i_rst_n ? i_slot_open_next : '0;
    slot_open_q  <= slot_seen_r;
  end

  // PROPERTIES
  logic [NUM_PORTS-1:0][BANK_W:0] port_lookups;
  logic [NUM_PORTS-1:0]           port_looked_up;
  logic [BANK_W:0]                fills;
  logic [BANK_W:0]                credits_returned;
  logic [BANK_W:0]                lookups;

  always_comb begin
    fills            = '0;
    lookups          = '0;
    credits_returned = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_lookups[port] = '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (lookup_valid[bank] && lookup[bank].port == PORT_W'(port)) begin
          port_lookups[port] = port_lookups[port] + 1'b1;
        end
      end
      port_looked_up[port] = port_lookups[port] != '0;
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      fills   = fills + (BANK_W + 1)'(fill_valid[bank]);
      lookups = lookups + (BANK_W + 1)'(lookup_valid[bank]);
    end
  end

  always @(posedge i_clk) begin
    if (CHECK == 0) begin
      // registered slots clear one edge into reset
      if (!i_rst_n) a_reset_ready : assert (!walk_ans_ready);
      if (!i_rst_n && !start_r && !past_rst_n_r) a_reset_quiet : assert (lookup_valid == '0 && fill_valid == '0);
    end

    if (CHECK == 0 && i_rst_n) begin
      // one grant per port, and a credit with every grant
      for (int port = 0; port < NUM_PORTS; port++) begin
        assert (port_lookups[port] <= 1);
        assert (miss_credit[port] == port_looked_up[port]);
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (lookup_valid[bank]) begin
          assert (32'(lookup[bank].port) < NUM_PORTS);
          assert (lookup[bank].miss.vpn[BANK_W-1:0] == BANK_W'(bank));
        end
      end

      // slots used only where they were opened
      if (past_rst_n_r) a_open_slots : assert (((lookup_valid | fill_valid) & ~slot_open_q) == '0);

      // one fill per cycle, alone on its bank, and its waiters get no lookup
      a_one_fill : assert (fills <= 1);
      a_fill_alone : assert ((fill_valid & lookup_valid) == '0);
      if (|fill_valid) begin
        a_fill_bank : assert (fill_valid[fill.tag.vpn[BANK_W-1:0]]);
        a_waiter_no_lookup : assert ((port_looked_up & fill.waiters.valid[NUM_PORTS-1:0]) == '0);
      end
    end

    if (CHECK == 1 && i_rst_n) begin
      // credits returned never exceed requests taken
      for (int port = 0; port < NUM_PORTS; port++) begin
        assert (credits_r[port] <= CREDIT_W'(QUEUE_DEPTH));
      end

      // the followed request is granted once, from its own port with its own fields
      if (|marked_lookup) begin
        a_watch_once : assert (watch_taken_r && !watch_granted_r);
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (marked_lookup[bank]) begin
            assert (lookup[bank].port == watch_port_r && BANK_W'(bank) == watch_bank_r
                    && lookup[bank].miss.prefetch == watch_prefetch_r);
          end
        end
      end
    end

    // the followed request reaches its bank within the bound
    if (CHECK == 2 && i_rst_n && watch_taken_r && !watch_granted_r) begin
      a_grant_bound : assert (watch_age_r <= AGE_W'(BOUND));
    end
  end

  // QUEUE INVARIANTS
  // Every credit the L1 lacks is a queued request or a grant on its way to
  // the bank, and the followed request sits in exactly one of those places.
  // Wait counters follow the queue order, and the followed request's age is
  // its wait counter plus one.
  logic [NUM_PORTS-1:0][QUEUE_DEPTH-1:0] queue_valid;
  logic [NUM_PORTS-1:0][QUEUE_DEPTH-1:0] queue_marked;
  logic [NUM_PORTS-1:0][QUEUE_DEPTH-1:0][BANK_W-1:0] marked_bank;
  logic [NUM_PORTS-1:0][QUEUE_DEPTH-1:0] marked_prefetch;
  logic [NUM_PORTS-1:0]                  grant_valid;
  logic [NUM_PORTS-1:0][QUEUE_DEPTH-1:0][WAIT_W-1:0] queue_wait;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_queue_view
    assign queue_valid[port] = u_dut.g_queue[port].u_queue.valid_r;
    assign grant_valid[port] = u_dut.u_resolve.o_grant_valid[port];
    assign queue_wait[port]  = u_dut.g_queue[port].u_queue.wait_r;
    for (genvar slot = 0; slot < QUEUE_DEPTH; slot++) begin : g_slot
      assign queue_marked[port][slot] = queue_valid[port][slot] && u_dut.g_queue[port].u_queue.entry_r[slot].vpn[MARK];
      assign marked_bank[port][slot] = u_dut.g_queue[port].u_queue.entry_r[slot].vpn[BANK_W-1:0];
      assign marked_prefetch[port][slot] = u_dut.g_queue[port].u_queue.entry_r[slot].prefetch;
    end
  end

  logic [NUM_PORTS-1:0][CREDIT_W:0] held;
  logic [CREDIT_W+2:0]              marked_count;

  always_comb begin
    marked_count = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      held[port] = (CREDIT_W + 1)'(grant_valid[port]);
      for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
        held[port] = held[port] + (CREDIT_W + 1)'(queue_valid[port][slot]);
        marked_count = marked_count + (CREDIT_W + 3)'(queue_marked[port][slot]);
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      marked_count = marked_count + (CREDIT_W + 3)'(marked_lookup[bank]);
    end
  end

  always @(posedge i_clk) begin
    if (CHECK != 0 && i_rst_n && !start_r && past_rst_n_r) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        assert ((CREDIT_W + 1)'(credits_r[port]) + held[port] == (CREDIT_W + 1)'(QUEUE_DEPTH));
      end
      assert (!watch_granted_r || watch_taken_r);
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
          if (queue_marked[port][slot]) begin
            assert (PORT_W'(port) == watch_port_r && marked_bank[port][slot] == watch_bank_r
                    && marked_prefetch[port][slot] == watch_prefetch_r);
          end
        end
      end
      a_watch_place : assert (marked_count == (CREDIT_W + 3)'(watch_taken_r && !watch_granted_r));
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
          if (queue_marked[port][slot] && queue_wait[port][slot] < WAIT_MAX) begin
            assert (32'(watch_age_r) == 32'(queue_wait[port][slot]) + 1);
          end
          if (queue_marked[port][slot] && queue_wait[port][slot] == WAIT_MAX) begin
            assert (watch_age_r == '1);
          end
        end
      end
    end
  end

  // PIPELINE INVARIANTS
  // A request named by a nomination register or a short list is still in its
  // slot with the same bank, or is the grant registered at the last edge. The
  // lists by bank match those by position, and a listed entry's nominee is
  // marked granted exactly when it is that grant. These make the properties
  // above provable by induction, and the grant bound task takes them too.
  logic [NUM_PORTS-1:0][QUEUE_DEPTH-1:0][BANK_W-1:0]  queue_bank;
  logic [NUM_PORTS-1:0][1:0]                          nominee_valid;
  logic [NUM_PORTS-1:0][1:0][$clog2(QUEUE_DEPTH)-1:0] nominee_slot;
  logic [NUM_PORTS-1:0][1:0][BANK_W-1:0]              nominee_bank;
  logic [NUM_PORTS-1:0][$clog2(QUEUE_DEPTH)-1:0]      grant_slot;
  logic [NUM_PORTS-1:0][QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] queue_older;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_pipe_view
    assign nominee_valid[port] = u_dut.g_queue[port].u_queue.o_nominee_valid;
    assign nominee_slot[port]  = u_dut.g_queue[port].u_queue.o_nominee_slot;
    assign nominee_bank[port]  = u_dut.g_queue[port].u_queue.o_nominee_bank;
    assign grant_slot[port]    = u_dut.u_resolve.o_grant_slot[port];
    assign queue_older[port]   = u_dut.g_queue[port].u_queue.older_r;
    for (genvar slot = 0; slot < QUEUE_DEPTH; slot++) begin : g_slot
      assign queue_bank[port][slot] = u_dut.g_queue[port].u_queue.entry_r[slot].vpn[BANK_W-1:0];
    end
  end

  logic [NUM_BANKS-1:0][BANK_W-1:0]                              position_bank;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0]                           list_valid;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0][NUM_PORTS-1:0]            list_port;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0][1:0]                      list_nominee;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0][NUM_PORTS-1:0]            bank_list_port;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0][$clog2(QUEUE_DEPTH)-1:0]  bank_list_slot;
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0][$clog2(QUEUE_DEPTH)-1:0]  candidate_slot;
  logic [NUM_PORTS-1:0][1:0]                                     nominee_granted;

  assign position_bank   = u_dut.u_rank.o_position_bank;
  assign list_valid      = u_dut.u_rank.o_list_valid;
  assign list_port       = u_dut.u_rank.o_list_port;
  assign list_nominee    = u_dut.u_rank.o_list_nominee;
  assign bank_list_port  = u_dut.u_rank.o_bank_list_port;
  assign bank_list_slot  = u_dut.u_rank.o_bank_list_slot;
  assign candidate_slot  = u_dut.u_rank.o_candidate_slot;
  assign nominee_granted = u_dut.u_resolve.nominee_granted_r;

  function automatic logic in_place(logic [QUEUE_DEPTH-1:0] valid, logic [QUEUE_DEPTH-1:0][BANK_W-1:0] bank,
                                    logic granted, logic [$clog2(QUEUE_DEPTH)-1:0] granted_slot,
                                    logic [$clog2(QUEUE_DEPTH)-1:0] slot, logic [BANK_W-1:0] want_bank);
    if (granted && granted_slot == slot) return !valid[slot];
    return valid[slot] && bank[slot] == want_bank;
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n && !start_r && past_rst_n_r) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int n = 0; n < 2; n++) begin
          if (nominee_valid[port][n]) begin
            assert (in_place(queue_valid[port], queue_bank[port], grant_valid[port], grant_slot[port],
                             nominee_slot[port][n], nominee_bank[port][n]));
          end
        end
        for (int i = 0; i < QUEUE_DEPTH; i++) begin
          if (queue_valid[port][i]) assert (!queue_older[port][i][i]);
          for (int j = 0; j < QUEUE_DEPTH; j++) begin
            if (i != j && queue_valid[port][i] && queue_valid[port][j]) begin
              assert (queue_older[port][i][j] != queue_older[port][j][i]);
              if (queue_older[port][i][j]) assert (queue_wait[port][j] > queue_wait[port][i] || queue_wait[port][j] == WAIT_MAX);
              for (int k = 0; k < QUEUE_DEPTH; k++) begin
                if (k != i && k != j && queue_valid[port][k] && queue_older[port][i][j] && queue_older[port][j][k]) begin
                  assert (queue_older[port][i][k]);
                end
              end
            end
          end
        end
        if (nominee_valid[port][1]) assert (nominee_valid[port][0] && nominee_slot[port][1] != nominee_slot[port][0]);
      end
      for (int k = 0; k < NUM_BANKS; k++) begin
        for (int r = 0; r < NUM_BANKS; r++) begin
          assert ((list_port[k][r] & (list_port[k][r] - 1'b1)) == '0);
          assert (list_valid[k][r] == (list_port[k][r] != '0));
          assert (bank_list_port[position_bank[k]][r] == list_port[k][r]);
          if (list_valid[k][r]) assert (list_nominee[k][r] == 2'b01 || list_nominee[k][r] == 2'b10);
          for (int port = 0; port < NUM_PORTS; port++) begin
            if (list_port[k][r][port]) begin
              assert (in_place(queue_valid[port], queue_bank[port], grant_valid[port], grant_slot[port],
                               bank_list_slot[position_bank[k]][r], position_bank[k]));
              assert (candidate_slot[position_bank[k]][port] == bank_list_slot[position_bank[k]][r]);
              for (int n = 0; n < 2; n++) begin
                if (list_nominee[k][r][n]) begin
                  assert (nominee_granted[port][n]
                          == (grant_valid[port] && grant_slot[port] == bank_list_slot[position_bank[k]][r]));
                end
              end
            end
          end
        end
      end
      assert (position_bank[0] != position_bank[1]);
    end
  end

  // QUEUE REGISTERS
  // Each slot's age rank counts its older queued requests, the dequeue
  // register holds the grant registered at the last edge, each nominee's
  // one-hot slot matches its slot register, the slot priorities follow the
  // waits, and the ports' tie values differ.
  localparam int unsigned PRIO_W = 4;
  localparam int unsigned URGENT_AT = 16;  // the scheduler's urgent wait

  logic [NUM_PORTS-1:0][QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] queue_rank;
  logic [NUM_PORTS-1:0][QUEUE_DEPTH-1:0]                  queue_dequeued;
  logic [NUM_PORTS-1:0][QUEUE_DEPTH-1:0][PRIO_W-1:0]      queue_prio;
  logic [NUM_PORTS-1:0][QUEUE_DEPTH-1:0]                  queue_urgent;
  logic [NUM_PORTS-1:0][PORT_W-1:0]                       port_tie;
  logic [NUM_PORTS-1:0][1:0][QUEUE_DEPTH-1:0]             nominee_at;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_register_view
    assign queue_rank[port]     = u_dut.g_queue[port].u_queue.rank;
    assign queue_dequeued[port] = u_dut.g_queue[port].u_queue.dequeue_r;
    assign queue_prio[port]     = u_dut.g_queue[port].u_queue.prio_r;
    assign queue_urgent[port]   = u_dut.g_queue[port].u_queue.urgent_r;
    assign port_tie[port]       = u_dut.tie_r[port];
    assign nominee_at[port]     = u_dut.g_queue[port].u_queue.nominee_at_r;
  end

  function automatic logic [PRIO_W-1:0] slot_prio(logic [WAIT_W-1:0] wait_cycles, logic prefetch, logic instruction);
    logic [PRIO_W-1:0] length;
    length = '0;
    for (int b = 0; b < WAIT_W; b++) begin
      if (wait_cycles[b]) length = PRIO_W'(b + 1);
    end
    if (wait_cycles >= WAIT_W'(URGENT_AT)) return '1;
    return (prefetch ? PRIO_W'(0) : instruction ? PRIO_W'(2) : PRIO_W'(1)) + length;
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n && !start_r && past_rst_n_r) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
          logic [QUEUE_DEPTH-1:0] counted;
          counted = queue_valid[port][slot] ? QUEUE_DEPTH'(1) : '0;
          for (int j = 0; j < QUEUE_DEPTH; j++) begin
            if (queue_valid[port][j] && queue_older[port][slot][j]) counted = counted << 1;
          end
          assert (queue_rank[port][slot] == counted);
          if (queue_valid[port][slot]) begin
            assert (queue_prio[port][slot] == slot_prio(queue_wait[port][slot], marked_prefetch[port][slot], port % 2 == 1));
            assert (queue_urgent[port][slot] == (queue_wait[port][slot] >= WAIT_W'(URGENT_AT)));
          end
        end
        assert (queue_dequeued[port] == (grant_valid[port] ? QUEUE_DEPTH'(1) << grant_slot[port] : '0));
        for (int n = 0; n < 2; n++) begin
          assert (nominee_at[port][n] == (nominee_valid[port][n] ? QUEUE_DEPTH'(1) << nominee_slot[port][n] : '0));
        end
        for (int other = port + 1; other < NUM_PORTS; other++) begin
          assert (port_tie[port] != port_tie[other]);
        end
      end
    end
  end

  // OLDEST URGENT REQUEST
  // Under the condition of the grant bound, the followed request leaves its
  // queue within HEAD_LIMIT + 1 cycles of being urgent and strictly older
  // than every other queued request.
  localparam int unsigned HEAD_LIMIT = 10;
  localparam int unsigned URGENT_WAIT = 16;  // the scheduler's

  logic       watch_oldest;
  logic [3:0] oldest_cycles_r;  // cycles the followed request has been the oldest

  always_comb begin
    logic [WAIT_W-1:0] watch_wait;
    logic              queued;
    watch_wait = '0;
    queued = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
        if (queue_marked[port][slot]) begin
          queued = 1'b1;
          watch_wait = queue_wait[port][slot];
        end
      end
    end
    watch_oldest = queued && watch_wait >= WAIT_W'(URGENT_WAIT) && watch_wait < WAIT_MAX;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
        if (queue_valid[port][slot] && !queue_marked[port][slot] && queue_wait[port][slot] >= watch_wait) begin
          watch_oldest = 1'b0;
        end
      end
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n || !watch_oldest) oldest_cycles_r <= '0;
    else if (oldest_cycles_r != '1) oldest_cycles_r <= oldest_cycles_r + 1'b1;
  end

  always @(posedge i_clk) begin
    if (CHECK == 3 && i_rst_n) begin
      a_oldest_granted : assert (oldest_cycles_r <= 4'(HEAD_LIMIT));
    end
  end

  // CONDITION OF THE GRANT BOUND
  // Each L1 has PORT_MISSES misses out at most, so one MSHR keeps one
  // request in the scheduler. A bank's slot is closed for at most
  // CLOSED_RUN cycles in a row, and walk answers come at any time. An
  // answer never names a port whose miss is still in the scheduler, which
  // the composition proves for one MSHR per port. The task also assumes
  // that other queued requests met the bound, which is no condition on the
  // block (see OTHER REQUESTS WITHIN THE BOUND).
  localparam int unsigned RUN_W = $clog2(CLOSED_RUN + 2);

  logic [NUM_BANKS-1:0][RUN_W-1:0] closed_run_r;
  logic [NUM_PORTS-1:0]            port_busy;

  if (CHECK == 2 && PORT_MISSES != 1) begin : g_bound_size
    $error("the grant bound task follows one miss per port");
  end

  always @(posedge i_clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (!i_rst_n || i_slot_open_next[bank]) closed_run_r[bank] <= '0;
      else if (closed_run_r[bank] != '1) closed_run_r[bank] <= closed_run_r[bank] + 1'b1;
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_busy[port] = credits_r[port] != CREDIT_W'(QUEUE_DEPTH) || i_miss_valid[port];
    end
    if (CHECK == 2 && i_rst_n) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (32'(closed_run_r[bank]) >= CLOSED_RUN) assume (i_slot_open_next[bank]);
      end
      if (i_walk_ans_valid) assume ((i_walk_ans_waiters & port_busy) == '0);
    end
  end

  // REQUESTS AHEAD OF THE FOLLOWED REQUEST
  // SETTLE cycles after it turns urgent, the followed request is ranked
  // below only the queued requests for its bank that are at least as old,
  // and no new one joins them. One of them, or the followed request, reaches
  // the bank within SLOT_GAP cycles: a fill, its write slot and a closed run,
  // then the slot kept for a lookup after another closed run. The followed
  // request's age less the cycles since the last such grant is then at most
  // its age when settled plus SLOT_GAP for each request that has gone.
  localparam int unsigned AHEAD_W = $clog2(NUM_PORTS * QUEUE_DEPTH + 1);
  localparam int unsigned GAP_W = $clog2(SLOT_GAP + 2);
  localparam int unsigned SETTLED_AGE = URGENT_AT + SETTLE + 1;

  logic [AHEAD_W-1:0] ahead;
  logic [AHEAD_W-1:0] ahead_r;
  logic               settled;
  logic [GAP_W-1:0]   gap;
  logic [GAP_W-1:0]   gap_r;
  logic [WAIT_W-1:0]  watch_wait;
  logic               misses_in_range;

  always_comb begin
    misses_in_range = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (credits_r[port] < CREDIT_W'(QUEUE_DEPTH - PORT_MISSES)) misses_in_range = 1'b0;
    end
    watch_wait = '0;
    ahead      = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
        if (queue_marked[port][slot]) watch_wait = queue_wait[port][slot];
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
        if (queue_valid[port][slot] && !queue_marked[port][slot] && queue_bank[port][slot] == watch_bank_r
            && queue_wait[port][slot] >= watch_wait) begin
          ahead = ahead + 1'b1;
        end
      end
    end
    settled = |queue_marked && watch_wait >= WAIT_W'(URGENT_AT + SETTLE);
    gap = ahead != ahead_r ? '0 : gap_r;
  end

  always @(posedge i_clk) begin
    ahead_r <= ahead;
    if (!i_rst_n || !settled) gap_r <= '0;
    else if (gap != '1) gap_r <= gap + 1'b1;
  end

  // WHERE THE GAP STANDS
  // Since the last grant at the followed bank, every cycle in which the
  // bank was open placed a walk answer or granted a lookup. Without a fill
  // since then the bank has been closed all along, and after a fill it has
  // been closed since the fill's slot, so the gap is the closed run, or the
  // gap at the fill plus its write slot and the closed run after it.
  logic [NUM_BANKS-1:0] fill_last;
  logic [NUM_BANKS-1:0] bank_open;
  logic [GAP_W-1:0]     fill_gap_r;  // the gap when the last walk answer was placed at the followed bank
  logic [RUN_W-1:0]     watch_run;

  assign fill_last = u_dut.u_resolve.fill_last_r;
  assign bank_open = u_dut.u_resolve.bank_open_r;
  assign watch_run = closed_run_r[watch_bank_r];

  always @(posedge i_clk) begin
    if (!settled) fill_gap_r <= '0;
    else if (walk_ans_ready && i_walk_ans_bank == watch_bank_r) fill_gap_r <= gap;
  end

  always @(posedge i_clk) begin
    if (CHECK == 2 && i_rst_n && settled && past_rst_n_r) begin
      if (!fill_last[watch_bank_r] && !bank_open[watch_bank_r]) begin
        a_gap_closed : assert (32'(gap) + 1 <= 32'(watch_run));
      end
      if (fill_last[watch_bank_r]) begin
        a_gap_fill : assert (32'(fill_gap_r) <= CLOSED_RUN);
        if (bank_open[watch_bank_r]) a_gap_fill_open : assert (32'(gap) <= 32'(fill_gap_r) + CLOSED_RUN + 2);
        else a_gap_fill_closed : assert (32'(gap) <= 32'(fill_gap_r) + 32'(watch_run) + 1);
      end
    end
  end

  always @(posedge i_clk) begin
    if (CHECK == 2 && i_rst_n) begin
      a_port_misses : assert (misses_in_range);
      // reset empties the queues, so no request is followed in the first cycle after it
      if (!past_rst_n_r) a_reset_empty : assert (queue_valid == '0 && !watch_taken_r);
      if (settled) begin
        a_ahead_gap : assert (32'(gap) < SLOT_GAP);
        a_ahead_score : assert (32'(watch_age_r) <= SETTLED_AGE + 32'(gap)
                                + (NUM_PORTS - 1 - 32'(ahead)) * SLOT_GAP);
      end
    end
  end

  // OTHER REQUESTS WITHIN THE BOUND
  // Every other queued request is assumed to have waited at most one cycle
  // past the bound asserted for the followed request. Any request can be the
  // followed one, so at the first cycle in which some request breaks the
  // bound every other request met it in the cycle before, the assumption
  // holds up to that cycle, and the proof rules that cycle out. The
  // assumption only removes states with requests far older than the bound.
  always_comb begin
    if (CHECK == 2 && i_rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
          if (queue_valid[port][slot] && !queue_marked[port][slot]) assume (queue_wait[port][slot] <= WAIT_W'(BOUND));
        end
      end
    end
  end

  // URGENT RULE
  // The scheduler's urgent rule as its assertions state it, here for any
  // slot offers, any walk answers and misses up to the credits. A port's
  // oldest request is ranked once it has waited URGENT_AT + 2 cycles and
  // was the oldest two cycles before. The count of usable slots at a bank
  // with ranked requests starts again after a lookup, a cycle without
  // ranked requests and a walk answer placed on another bank that names
  // the port of a ranked request. While it has passed a slot, the bank's
  // last use was a fill and the answer hold is on.
  localparam int unsigned RANKED_WAIT = URGENT_AT + 2;

  logic [NUM_PORTS-1:0][QUEUE_DEPTH-1:0]               head_at;  // oldest queued request, one-hot
  logic [NUM_PORTS-1:0][QUEUE_DEPTH-1:0]               head_q1;
  logic [NUM_PORTS-1:0][QUEUE_DEPTH-1:0]               head_q2;
  logic [NUM_PORTS-1:0][WAIT_W-1:0]                    head_wait;
  logic [NUM_PORTS-1:0][BANK_W-1:0]                    head_bank;
  logic [NUM_PORTS-1:0][QUEUE_DEPTH-1:0]               dequeue;
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0]                 ranked_at;
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0]                 granted_at;
  logic [NUM_PORTS-1:0]                                named;
  logic [NUM_BANKS-1:0]                                usable;
  logic [NUM_BANKS-1:0]                                excused;
  logic [NUM_BANKS-1:0]                                unnamed_waits;
  logic [NUM_BANKS-1:0][WAIT_W-1:0]                    unnamed_wait_max;
  logic [NUM_BANKS-1:0][1:0]                           passed_r;
  logic [NUM_BANKS-1:0]                                hold_on;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_rule_view
    assign dequeue[port] = u_dut.dequeue[port];
  end

  assign hold_on = u_dut.u_resolve.fill_last_r & u_dut.u_resolve.answer_hold_r;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      head_wait[port] = '0;
      head_bank[port] = '0;
      for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
        head_at[port][slot] = queue_valid[port][slot] && (queue_valid[port] & queue_older[port][slot]) == '0;
        if (head_at[port][slot]) begin
          head_wait[port] = queue_wait[port][slot];
          head_bank[port] = queue_bank[port][slot];
        end
      end
      named[port] = walk_ans_ready && i_walk_ans_waiters[port];
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      unnamed_waits[bank]    = 1'b0;
      unnamed_wait_max[bank] = '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        ranked_at[bank][port] = head_at[port] != '0 && head_at[port] == head_q1[port] && head_at[port] == head_q2[port]
          && head_wait[port] >= WAIT_W'(RANKED_WAIT) && head_bank[port] == BANK_W'(bank);
        granted_at[bank][port] = 1'b0;
        for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
          if (dequeue[port][slot] && queue_bank[port][slot] == BANK_W'(bank)) granted_at[bank][port] = 1'b1;
        end
        if (ranked_at[bank][port] && !named[port]) begin
          unnamed_waits[bank] = 1'b1;
          if (head_wait[port] > unnamed_wait_max[bank]) unnamed_wait_max[bank] = head_wait[port];
        end
      end
      usable[bank]  = slot_seen_r[bank] && !fill_valid[bank];  // the harness's answers carry no fault
      excused[bank] = walk_ans_ready && i_walk_ans_bank != BANK_W'(bank) && |(ranked_at[bank] & named);
    end
  end

  always @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      head_q1[port] <= i_rst_n ? head_at[port] : '0;
      head_q2[port] <= i_rst_n ? head_q1[port] : '0;
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (!i_rst_n || !(|ranked_at[bank]) || |granted_at[bank] || excused[bank]) passed_r[bank] <= '0;
      else if (usable[bank] && passed_r[bank] != '1) passed_r[bank] <= passed_r[bank] + 2'd1;
    end
  end

  logic rule_in_order;
  logic rule_hold;
  logic rule_slot;
  logic rule_first;

  always_comb begin
    rule_in_order = 1'b1;
    rule_hold     = 1'b1;
    rule_slot     = 1'b1;
    rule_first    = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
        if (queue_valid[port][slot] && queue_wait[port][slot] >= WAIT_W'(RANKED_WAIT)
            && (dequeue[port] & ~queue_older[port][slot] & ~(QUEUE_DEPTH'(1) << slot)) != '0) begin
          rule_in_order = 1'b0;
        end
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (|ranked_at[bank] && passed_r[bank] != '0 && !hold_on[bank]) rule_hold = 1'b0;
      if (|ranked_at[bank] && usable[bank] && passed_r[bank] != '0 && !excused[bank] && !(|granted_at[bank])) begin
        rule_slot = 1'b0;
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (granted_at[bank][port] && unnamed_waits[bank]
            && !(ranked_at[bank][port] && dequeue[port] == head_at[port] && head_wait[port] >= unnamed_wait_max[bank])) begin
          rule_first = 1'b0;
        end
      end
    end
  end

  always @(posedge i_clk) begin
    if (CHECK == 4 && i_rst_n && !start_r && past_rst_n_r) begin
      a_rule_in_order : assert (rule_in_order);
      a_rule_hold : assert (rule_hold);
      a_rule_slot : assert (rule_slot);
      a_rule_first : assert (rule_first);
    end
  end

  // COVER
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      c_two_lookups : cover (lookups == 2);
      c_fill_and_lookup : cover (|fill_valid && |lookup_valid);
      c_watch_granted : cover (|marked_lookup && watch_age_r >= AGE_W'(6));
      if (CHECK != 2) c_full_queue : cover (credits_r[0] == '0 && credits_r[1] == '0);
      // under the grant bound's condition, a settled request that had others ahead reaches its bank
      if (CHECK == 2) c_settled_granted : cover (|marked_lookup && watch_age_r >= AGE_W'(URGENT_AT + SETTLE + 3) && ahead_r != '0);
    end
  end

endmodule
