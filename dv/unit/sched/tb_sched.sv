// Unit testbench of the request scheduler against a sequential reference of the matching.
module tb_sched;

  parameter int unsigned PORTS = hs_pkg::NUM_PORTS;
  parameter int unsigned BANKS = hs_pkg::NUM_BANKS;
  parameter int unsigned DEPTH = hs_pkg::PORT_QUEUE_DEPTH;
  parameter int unsigned RANDOM_CYCLES = 24000;

  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned BOUND = 64;
  localparam int unsigned URGENT_WAIT = 16;
  localparam int unsigned PRIO_URGENT = 15;
  localparam int unsigned WAIT_MAX = (1 << $clog2(BOUND + 1)) - 1;
  localparam int unsigned ANSWER_W = $bits(hs_pkg::walk_ans_t);
  localparam int unsigned MISS_W = $bits(hs_pkg::miss_req_t);
  localparam longint WATCHDOG_CYCLES = 200000;
  localparam int unsigned SWEEP_FULL_FROM = 30;  // hot bank's miss queue full, from reset
  localparam int unsigned SWEEP_FULL_TO = 70;

  // SWEEP BURST
  // Bank and prefetch bit of each port's miss in the four cycles of the burst,
  // port 0 first. They are fixed rather than drawn, so the case places 27
  // requests on bank 0 whatever ran before it and on either simulator.
  localparam int unsigned SWEEP_BURST = 4;
  localparam int SWEEP_BANK[SWEEP_BURST][PORTS] = '{
      '{2, 2, 2, 3, 1, 2, 1, 2, 0, 0, 0, 0, 3, 1, 1, 3},
      '{0, 0, 3, 0, 3, 0, 2, 2, 0, 0, 3, 0, 0, 0, 0, 0},
      '{3, 0, 1, 3, 1, 0, 0, 2, 3, 0, 2, 1, 0, 0, 0, 1},
      '{2, 2, 1, 1, 0, 3, 0, 1, 3, 1, 1, 0, 0, 2, 0, 2}
  };
  localparam bit SWEEP_PREFETCH[SWEEP_BURST][PORTS] = '{
      '{0, 1, 0, 0, 1, 1, 1, 0, 1, 0, 0, 0, 0, 1, 1, 0},
      '{1, 0, 1, 0, 0, 0, 0, 0, 0, 1, 0, 0, 0, 1, 0, 1},
      '{0, 0, 0, 0, 0, 0, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0},
      '{0, 0, 0, 0, 0, 0, 0, 1, 0, 0, 0, 0, 1, 0, 0, 0}
  };

  // DUT
  logic                          clk;
  logic                          rst_n;
  logic              [PORTS-1:0] miss_valid;
  hs_pkg::miss_req_t [PORTS-1:0] miss;
  logic              [PORTS-1:0] miss_credit;
  logic              [BANKS-1:0] slot_open;  // offers as the scheduler has registered them
  logic              [BANKS-1:0] slot_open_next;
  logic              [BANKS-1:0] lookup_valid;
  hs_pkg::bank_req_t [BANKS-1:0] lookup;
  logic                          walk_ans_valid;
  logic                          walk_ans_ready;
  hs_pkg::walk_ans_t             walk_ans;
  hs_pkg::walk_ans_t             walk_ans_home;  // with the one-hot bank that the tracker sets from the tag
  logic              [BANKS-1:0] fill_valid;
  hs_pkg::walk_ans_t             fill;

  always_comb begin
    walk_ans_home      = walk_ans;
    walk_ans_home.bank = hs_pkg::NUM_BANKS'(1) << walk_ans.tag.vpn[BANK_W-1:0];
  end

  hs_sched #(
      .NUM_PORTS  (PORTS),
      .NUM_BANKS  (BANKS),
      .QUEUE_DEPTH(DEPTH)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_miss_valid    (miss_valid),
      .i_miss          (miss),
      .o_miss_credit   (miss_credit),
      .i_slot_open_next(slot_open_next),
      .o_lookup_valid  (lookup_valid),
      .o_lookup        (lookup),
      .i_walk_ans_valid(walk_ans_valid),
      .o_walk_ans_ready(walk_ans_ready),
      .i_walk_ans      (walk_ans_home),
      .o_fill_valid    (fill_valid),
      .o_fill          (fill)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // REFERENCE STATE
  typedef struct {
    bit     valid;
    longint id;
    int     bank;
    int     port;
    int     prio;
    int     wait_cycles;
    int     rank;         // distance after the rotating port pointer, lower wins
  } nominee_t;

  typedef struct {
    longint            id;
    int                port;
    int                bank;
    bit                prefetch;
    longint            first;     // first cycle in the queue
    longint            driven;    // cycle the L1 drove the miss
    hs_pkg::miss_req_t payload;
  } request_t;

  request_t queue_q[PORTS][$];
  request_t outstanding[longint];
  nominee_t nominee_now[PORTS][2];
  nominee_t nominee_prev[PORTS][2];
  nominee_t nominee_prev2[PORTS][2];
  longint granted_prev[PORTS];  // id granted at t-1, or -1
  longint granted_prev2[PORTS];  // id granted at t-2, or -1
  int port_pointer;
  int bank_pointer;
  int bank_pointer_prev;

  // expected registered outputs of the next cycle
  bit expect_lookup[BANKS];
  longint expect_id[BANKS];
  int expect_port[BANKS];
  bit expect_fill[BANKS];
  hs_pkg::walk_ans_t expect_fill_answer;
  bit fill_write[BANKS];  // the bank writes a fill in this cycle's slot
  bit fill_last[BANKS];  // a fill was the last use of the bank
  bit answer_hold[BANKS];  // no walk answer is placed on the bank in this cycle
  bit slot_kept[BANKS];  // a usable slot passed under the hold for an urgent lookup

  // STIMULUS STATE
  int credits[PORTS];
  longint next_id;
  longint cycle;
  bit checking;
  int miss_percent;
  int close_percent;
  int answer_percent;
  int prefetch_percent;
  int hot_bank;  // -1 for uniform banks
  int hot_percent;  // share of the misses sent to the hot bank
  bit sweep;  // banks open every other cycle, as in a sweep after reset
  longint sweep_start;
  int reset_hold;
  int directed_port;  // one request on this port after reset, or -1
  int directed_bank;
  longint latency_id;
  longint latency_seen;
  bit reset_burst;  // drive misses on every port after reset
  int active_ports;  // only ports below this send misses
  int answer_home;  // bank of every walk answer, or -1 for any
  bit open_every_other;  // no bank closes its slot in two cycles in a row

  // RESULTS
  longint checks;
  longint failures;
  longint grants;
  longint worst_wait;
  longint window_grants;
  longint window_cycles;
  longint fills_placed;
  longint write_slots_masked;  // open slots left empty for a fill's write
  longint answers_held;  // cycles a walk answer waits for an urgent lookup
  longint answer_wait;  // cycles the answer on offer has waited
  int answer_slots_seen;  // usable slots of its home bank the answer let pass
  longint answer_worst_wait;
  int answer_worst_slots;
  longint urgent_cycles;  // cycles with an urgent request queued for the hot bank
  longint hot_grants;
  bit fill_after[BANKS];
  longint requests_dropped_by_reset;
  longint hot_first[$];  // first queue cycle of each hot bank request
  longint hot_open[$];  // cycles the hot bank's slot was open
  longint hot_idle;  // open hot bank slots left empty while a request was due
  longint hot_worst_wait;

  task automatic fail(input string what);
    failures++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) fail(what);
  endtask

  function automatic int bit_length(input int value);
    int length = 0;
    while (value > 0) begin
      length++;
      value = value >> 1;
    end
    return length;
  endfunction

  // a beats b: priority, then longer wait, then rotating port order
  function automatic bit beats(input nominee_t a, input nominee_t b);
    if (a.prio != b.prio) return a.prio > b.prio;
    if (a.wait_cycles != b.wait_cycles) return a.wait_cycles > b.wait_cycles;
    return a.rank < b.rank;
  endfunction

  function automatic bit pick_percent(input int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // NOMINATION
  task automatic nominate();
    for (int p = 0; p < PORTS; p++) begin
      for (int n = 0; n < 2; n++) begin
        nominee_now[p][n].valid = 1'b0;
        if (n < queue_q[p].size() && !(n > 0 && cycle - queue_q[p][0].first >= URGENT_WAIT)) begin
          request_t request = queue_q[p][n];
          int exponent;
          int waited = int'(cycle - request.first);
          if (waited > WAIT_MAX) waited = WAIT_MAX;
          if (request.prefetch) exponent = 0;
          else if (p % 2 == 1) exponent = 2;
          else exponent = 1;
          nominee_now[p][n].valid       = 1'b1;
          nominee_now[p][n].id          = request.id;
          nominee_now[p][n].bank        = request.bank;
          nominee_now[p][n].port        = p;
          nominee_now[p][n].wait_cycles = waited;
          nominee_now[p][n].prio        = exponent + bit_length(waited);
          if (waited >= URGENT_WAIT) nominee_now[p][n].prio = PRIO_URGENT;
          nominee_now[p][n].rank        = (p - port_pointer + PORTS) % PORTS;
        end
      end
    end
  endtask

  // MATCHING OF ONE CYCLE
  // Candidates are the nominations of two cycles ago. Requests granted two
  // cycles ago are dropped before the lists are cut to BANKS entries, those
  // granted one cycle ago only while the lists are walked.
  bit     match_lookup[BANKS];
  int     match_port  [BANKS];
  longint match_id    [BANKS];
  bit     match_place;

  task automatic match(input bit answer_valid, input int answer_bank,
                       input logic [PORTS-1:0] waiters);
    nominee_t list   [BANKS] [$];
    int       count  [BANKS];
    int       order  [    $];
    bit       enable [BANKS];
    bit       matched[PORTS];

    for (int b = 0; b < BANKS; b++) begin
      count[b] = 0;
      for (int p = 0; p < PORTS; p++) begin
        nominee_t best;
        bit       found = 1'b0;
        bit       requests_bank = 1'b0;
        for (int n = 0; n < 2; n++) begin
          nominee_t candidate = nominee_prev2[p][n];
          if (candidate.valid && candidate.bank == b) begin
            requests_bank = 1'b1;
            if (candidate.id != granted_prev2[p] && (!found || beats(candidate, best))) begin
              best  = candidate;
              found = 1'b1;
            end
          end
        end
        if (requests_bank) count[b]++;
        if (found) begin
          int at = 0;
          while (at < list[b].size() && beats(list[b][at], best)) at++;
          list[b].insert(at, best);
        end
      end
      while (list[b].size() > BANKS) void'(list[b].pop_back());
    end

    // fewest candidates first, equal counts from the rotating bank pointer
    for (int b = 0; b < BANKS; b++) begin
      int at = 0;
      while (at < order.size()
             && (count[order[at]] < count[b]
                 || (count[order[at]] == count[b]
                     && (order[at] - bank_pointer_prev + BANKS) % BANKS
                        < (b - bank_pointer_prev + BANKS) % BANKS))) begin
        at++;
      end
      order.insert(at, b);
    end

    // The bank keeps its slot open after a fill, and the scheduler masks it
    // for the write of a fill without a fault.
    match_place = answer_valid && slot_open[answer_bank] && !answer_hold[answer_bank];
    if (answer_valid && slot_open[answer_bank] && answer_hold[answer_bank] && !fill_write[answer_bank]) begin
      answers_held++;
    end
    for (int b = 0; b < BANKS; b++) slot_kept[b] = slot_open[b] && !fill_write[b] && answer_hold[b];
    for (int b = 0; b < BANKS; b++) begin
      enable[b]       = slot_open[b] && !fill_write[b] && !(match_place && answer_bank == b);
      match_lookup[b] = 1'b0;
    end
    for (int p = 0; p < PORTS; p++) matched[p] = 1'b0;

    foreach (order[k]) begin
      int b = order[k];
      if (enable[b]) begin
        for (int i = 0; i < list[b].size(); i++) begin
          nominee_t candidate = list[b][i];
          if (!matched[candidate.port]
              && !(match_place && waiters[candidate.port])
              && candidate.id != granted_prev[candidate.port]) begin
            matched[candidate.port] = 1'b1;
            match_lookup[b]         = 1'b1;
            match_port[b]           = candidate.port;
            match_id[b]             = candidate.id;
            break;
          end
        end
      end
    end
  endtask

  task automatic clear_reference();
    for (int p = 0; p < PORTS; p++) begin
      requests_dropped_by_reset += queue_q[p].size();
      queue_q[p].delete();
      for (int n = 0; n < 2; n++) begin
        nominee_now[p][n].valid   = 1'b0;
        nominee_prev[p][n].valid  = 1'b0;
        nominee_prev2[p][n].valid = 1'b0;
      end
      granted_prev[p]  = -1;
      granted_prev2[p] = -1;
      credits[p]       = DEPTH;
    end
    for (int b = 0; b < BANKS; b++) fill_after[b] = 1'b0;
    outstanding.delete();
    for (int b = 0; b < BANKS; b++) begin
      expect_lookup[b] = 1'b0;
      expect_fill[b]   = 1'b0;
      fill_write[b]    = 1'b0;
      fill_last[b]     = 1'b0;
      answer_hold[b]   = 1'b0;
      slot_kept[b]     = 1'b0;
    end
    answer_wait       = 0;
    answer_slots_seen = 0;
    port_pointer      = 0;
    bank_pointer      = 0;
    bank_pointer_prev = 0;
  endtask

  // STIMULUS
  function automatic hs_pkg::walk_ans_t random_answer();
    logic [ANSWER_W-1:0] bits;
    hs_pkg::walk_ans_t answer;
    for (int i = 0; i < ANSWER_W; i++) bits[i] = 1'($urandom_range(1, 0));
    answer = hs_pkg::walk_ans_t'(bits);
    if (pick_percent(60)) answer.result.fault = hs_pkg::FAULT_NONE;
    answer.waiters.valid = '0;
    for (int p = 0; p < PORTS; p++) answer.waiters.valid[p] = pick_percent(25);
    return answer;
  endfunction

  function automatic hs_pkg::miss_req_t random_miss(input int bank, input longint id);
    logic [MISS_W-1:0] bits;
    hs_pkg::miss_req_t request;
    for (int i = 0; i < MISS_W; i++) bits[i] = 1'($urandom_range(1, 0));
    request          = hs_pkg::miss_req_t'(bits);
    request.vpn      = {hs_pkg::VPN_W'(id), BANK_W'(bank)};
    request.prefetch = pick_percent(prefetch_percent);
    return request;
  endfunction

  task automatic drive_next();
    logic              [PORTS-1:0] next_miss_valid;
    hs_pkg::miss_req_t [PORTS-1:0] next_miss;
    logic              [BANKS-1:0] next_open;
    bit                            next_rst_n;
    longint                        slot;
    int                            burst;
    bit                            in_burst;

    slot       = cycle + 2 - sweep_start;  // sweep cycle of the slot offer driven now
    burst      = int'(cycle - sweep_start) - 1;
    in_burst   = sweep && burst >= 0 && burst < SWEEP_BURST;
    next_rst_n = (reset_hold == 0);
    if (reset_hold > 0) reset_hold--;

    next_miss_valid = '0;
    next_miss       = miss;
    for (int p = 0; p < PORTS; p++) begin
      bit send = reset_burst || pick_percent(miss_percent) || (!rst_n && directed_port == p);
      if (next_rst_n && credits[p] > 0 && send && p < active_ports) begin
        int       bank;
        request_t request;
        if (in_burst) bank = SWEEP_BANK[burst][p];
        else if (hot_bank >= 0 && (hot_percent >= 100 || pick_percent(hot_percent))) bank = hot_bank;
        else bank = int'($urandom_range(BANKS - 1, 0));
        if (!rst_n && directed_port == p) begin
          bank          = directed_bank;
          latency_id    = next_id;
          directed_port = -1;
        end
        next_miss_valid[p]   = 1'b1;
        next_miss[p]         = random_miss(bank, next_id);
        if (in_burst) next_miss[p].prefetch = SWEEP_PREFETCH[burst][p];
        request.id           = next_id;
        request.port         = p;
        request.bank         = bank;
        request.prefetch     = next_miss[p].prefetch;
        request.driven       = cycle + 1;
        request.first        = cycle + 2;
        request.payload      = next_miss[p];
        outstanding[next_id] = request;
        if (sweep && bank == hot_bank) hot_first.push_back(request.first);
        credits[p]--;
        next_id++;
      end
    end
    if (next_rst_n) reset_burst = 1'b0;

    for (int b = 0; b < BANKS; b++) begin
      next_open[b] = !pick_percent(close_percent);
      if (open_every_other && !slot_open_next[b]) next_open[b] = 1'b1;
    end

    // Banks open every other cycle, as in the sweep after reset. The hot
    // bank's miss queue fills for a while and closes half of its open slots.
    // The pattern counts from the sweep's start, so it does not depend on
    // the cycle the case starts in.
    if (sweep) begin
      for (int b = 0; b < BANKS; b++) begin
        next_open[b] = slot % 2 == 1;
        if (b == hot_bank && slot >= SWEEP_FULL_FROM && slot < SWEEP_FULL_TO && slot % 4 == 3) begin
          next_open[b] = 1'b0;
        end
      end
    end

    // the tracker holds an answer until it is taken
    if (!next_rst_n) begin
      walk_ans_valid <= 1'b0;
    end else if (!walk_ans_valid || walk_ans_ready || !rst_n) begin
      if (pick_percent(answer_percent)) begin
        automatic hs_pkg::walk_ans_t answer = random_answer();
        if (answer_home >= 0) answer.tag.vpn[BANK_W-1:0] = BANK_W'(answer_home);
        walk_ans_valid <= 1'b1;
        walk_ans       <= answer;
      end else begin
        walk_ans_valid <= 1'b0;
      end
    end

    rst_n      <= next_rst_n;
    miss_valid <= next_miss_valid;
    miss       <= next_miss;
    slot_open      <= rst_n ? slot_open_next : '0;
    slot_open_next <= next_open;
  endtask

  // CYCLE
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);

    if (!rst_n) begin
      clear_reference();
      checking = 1'b1;
    end else if (checking) begin
      automatic int answer_bank = int'(walk_ans.tag.vpn[BANK_W-1:0]);

      // nothing at a bank in the write slot of a fill without a fault
      for (int b = 0; b < BANKS; b++) begin
        check(!(fill_after[b] && (lookup_valid[b] || fill_valid[b])), $sformatf(
              "bank %0d driven in the write slot of a fill", b));
        fill_after[b] = fill_valid[b] && fill.result.fault == hs_pkg::FAULT_NONE;
      end

      // registered outputs against last cycle's expectation
      for (int b = 0; b < BANKS; b++) begin
        check(lookup_valid[b] == expect_lookup[b], $sformatf(
              "bank %0d lookup valid %0b, expected %0b", b, lookup_valid[b], expect_lookup[b]));
        if (lookup_valid[b] && expect_lookup[b]) begin
          check(int'(lookup[b].port) == expect_port[b] && outstanding.exists(expect_id[b]
                ) && lookup[b].miss == outstanding[expect_id[b]].payload, $sformatf(
                "bank %0d granted port %0d id %0d, expected port %0d id %0d",
                b,
                lookup[b].port,
                longint'(lookup[b].miss.vpn >> BANK_W),
                expect_port[b],
                expect_id[b]
                ));
        end
        check(fill_valid[b] == expect_fill[b], $sformatf("bank %0d fill valid %0b", b, fill_valid[b]
              ));
        if (fill_valid[b] && expect_fill[b]) begin
          check(fill == expect_fill_answer, $sformatf("bank %0d fill payload", b));
        end
      end

      // end to end: each request granted once, credits and the grant bound
      for (int p = 0; p < PORTS; p++) begin
        automatic bit granted = 1'b0;
        for (int b = 0; b < BANKS; b++) granted |= lookup_valid[b] && int'(lookup[b].port) == p;
        check(miss_credit[p] == granted, $sformatf(
              "port %0d credit %0b with grant %0b", p, miss_credit[p], granted));
        if (miss_credit[p]) credits[p]++;
        check(credits[p] <= DEPTH, $sformatf("port %0d holds %0d credits", p, credits[p]));
      end
      for (int b = 0; b < BANKS; b++) begin
        if (lookup_valid[b] && expect_lookup[b] && outstanding.exists(expect_id[b])) begin
          automatic longint waited = cycle - outstanding[expect_id[b]].first;
          if (expect_id[b] == latency_id) latency_seen = cycle - outstanding[expect_id[b]].driven;
          if (waited > worst_wait) worst_wait = waited;
          check(waited < BOUND, $sformatf("id %0d waited %0d cycles", expect_id[b], waited));
          if (b == hot_bank && waited > hot_worst_wait) hot_worst_wait = waited;
          if (b == hot_bank) hot_grants++;
          outstanding.delete(expect_id[b]);
          grants++;
          window_grants++;
        end
      end
      window_cycles++;

      // this cycle's matching
      nominate();
      match(walk_ans_valid, answer_bank, walk_ans.waiters.valid[PORTS-1:0]);

      // HOT BANK SLOTS
      // A request can be at its bank three cycles after it enters its queue.
      if (sweep && slot_open[hot_bank]) begin
        automatic bit due = 1'b0;
        hot_open.push_back(cycle);
        for (int p = 0; p < PORTS; p++) begin
          foreach (queue_q[p][i]) begin
            if (queue_q[p][i].bank == hot_bank && cycle - queue_q[p][i].first >= 2) due = 1'b1;
          end
        end
        if (due && !match_lookup[hot_bank]) hot_idle++;
      end
      check(walk_ans_ready == match_place, $sformatf(
            "walk answer ready %0b, expected %0b", walk_ans_ready, match_place));

      // ANSWER WAIT
      // An answer on offer is placed at the latest in the second usable slot
      // of its home bank that it sees.
      if (walk_ans_valid) begin
        automatic bit usable = slot_open[answer_bank] && !fill_write[answer_bank];
        if (usable && !walk_ans_ready) answer_slots_seen++;
        if (walk_ans_ready) begin
          if (answer_wait > answer_worst_wait) answer_worst_wait = answer_wait;
          if (answer_slots_seen > answer_worst_slots) answer_worst_slots = answer_slots_seen;
          answer_wait       = 0;
          answer_slots_seen = 0;
        end else begin
          answer_wait++;
        end
        check(answer_slots_seen <= 1, $sformatf(
              "walk answer let %0d usable slots of bank %0d pass", answer_slots_seen, answer_bank));
      end
      for (int b = 0; b < BANKS; b++) begin
        expect_lookup[b] = match_lookup[b];
        expect_port[b]   = match_port[b];
        expect_id[b]     = match_id[b];
        expect_fill[b]   = match_place && answer_bank == b;
      end
      if (match_place) begin
        expect_fill_answer = walk_ans_home;
        fills_placed++;
      end
      for (int b = 0; b < BANKS; b++) begin
        if (fill_write[b] && slot_open[b]) write_slots_masked++;
        fill_write[b] = match_place && answer_bank == b
          && walk_ans.result.fault == hs_pkg::FAULT_NONE;
      end

      // After a fill, a bank with an urgent request waiting keeps one usable
      // slot for a lookup before the next walk answer, taken or not.
      for (int b = 0; b < BANKS; b++) begin
        automatic bit urgent = 1'b0;
        for (int p = 0; p < PORTS; p++) begin
          foreach (queue_q[p][i]) begin
            if (queue_q[p][i].bank == b && cycle - queue_q[p][i].first >= URGENT_WAIT) urgent = 1'b1;
          end
        end
        if (match_place && answer_bank == b) fill_last[b] = 1'b1;
        else if (match_lookup[b] || slot_kept[b]) fill_last[b] = 1'b0;
        answer_hold[b] = fill_write[b] || (fill_last[b] && urgent);
        if (urgent && b == hot_bank) urgent_cycles++;
      end

      // queues after the dequeue and enqueue at this edge
      for (int p = 0; p < PORTS; p++) begin
        granted_prev2[p] = granted_prev[p];
        granted_prev[p]  = -1;
      end
      for (int b = 0; b < BANKS; b++) begin
        if (match_lookup[b]) begin
          automatic int p = match_port[b];
          granted_prev[p] = match_id[b];
          for (int i = 0; i < queue_q[p].size(); i++) begin
            if (queue_q[p][i].id == match_id[b]) begin
              queue_q[p].delete(i);
              break;
            end
          end
        end
      end
      for (int p = 0; p < PORTS; p++) begin
        if (miss_valid[p]) begin
          automatic longint id = longint'(miss[p].vpn >> BANK_W);
          check(outstanding.exists(id), "miss not known to the scoreboard");
          queue_q[p].push_back(outstanding[id]);
        end
      end
      nominee_prev2     = nominee_prev;
      nominee_prev      = nominee_now;
      bank_pointer_prev = bank_pointer;
      bank_pointer      = (bank_pointer + 1) % BANKS;
      port_pointer      = (port_pointer + 1) % PORTS;
    end

    drive_next();
  end

  // PHASES
  task automatic run(input longint cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic reset_for(input int cycles, input bit burst);
    reset_hold  = cycles;
    reset_burst = burst;
    @(posedge clk);
    while (reset_hold > 0 || !rst_n) @(posedge clk);
  endtask

  task automatic run_round(input int round);
    worst_wait = 0;
    run(RANDOM_CYCLES / 8);
    $display(
        "sched: round %0d, misses %0d%%, closures %0d%%, answers %0d%%, prefetch %0d%%, hot bank %0d, worst wait %0d",
        round, miss_percent, close_percent, answer_percent, prefetch_percent, hot_bank, worst_wait);
  endtask

  // Giving each open slot to the oldest request that can take it reaches the
  // least worst wait of any order, since every request is held to one bound.
  function automatic longint least_worst_wait();
    longint firsts[$];
    longint worst = 0;
    int     next = 0;
    firsts = hot_first;
    firsts.sort();
    foreach (hot_open[k]) begin
      if (next < firsts.size() && hot_open[k] - firsts[next] >= 2) begin
        if (hot_open[k] + 1 - firsts[next] > worst) worst = hot_open[k] + 1 - firsts[next];
        next++;
      end
    end
    if (next < firsts.size()) return -1;
    return worst;
  endfunction

  task automatic run_sweep();
    longint least;
    miss_percent   = 0;
    close_percent  = 0;
    answer_percent = 0;
    hot_bank       = 0;
    hot_first.delete();
    hot_open.delete();
    hot_idle       = 0;
    hot_worst_wait = 0;
    reset_for(2, 1'b0);
    sweep_start  = cycle;
    sweep        = 1'b1;
    miss_percent = 100;
    run(4);
    miss_percent = 0;
    run(3 * BOUND);
    least = least_worst_wait();
    $display("sched: sweep, %0d requests for bank %0d, %0d open slots, worst wait %0d, least any order reaches %0d, %0d slots idle",
             hot_first.size(), hot_bank, hot_open.size(), hot_worst_wait, least, hot_idle);
    check(hot_idle == 0, "hot bank slot left empty while a request was due");
    check(least > 0 && hot_worst_wait <= least, "hot bank requests not served oldest first");
    sweep       = 1'b0;
    hot_bank    = -1;
    hot_percent = 100;
    drain();
  endtask

  // Three ports send every miss to bank 0, so urgent requests wait for it
  // without end, while walk answers for bank 0 are always on offer. The
  // banks open at random but never close twice in a row, then strictly
  // every other cycle.
  task automatic run_hold();
    longint held_before = answers_held;
    hot_bank           = 0;
    hot_percent        = 100;
    active_ports       = 3;
    answer_home        = 0;
    open_every_other   = 1'b1;
    prefetch_percent   = 20;
    urgent_cycles      = 0;
    hot_grants         = 0;
    hot_worst_wait     = 0;
    answer_worst_wait  = 0;
    answer_worst_slots = 0;
    miss_percent       = 100;
    answer_percent     = 100;
    for (int pattern = 0; pattern < 2; pattern++) begin
      close_percent = pattern == 0 ? 50 : 100;
      run(3000);
    end
    $display("sched: hold, %0d grants at bank 0, worst wait %0d, urgent requests queued in %0d of 6000 cycles",
             hot_grants, hot_worst_wait, urgent_cycles);
    $display("sched: hold, %0d cycles an answer waited for a kept slot, worst answer wait %0d cycles, %0d usable slots passed",
             answers_held - held_before, answer_worst_wait, answer_worst_slots);
    check(urgent_cycles > 5000, "urgent requests for bank 0 did not last");
    check(answers_held > held_before, "no walk answer waited for a kept slot");
    check(hot_grants > 1000, "too few lookups at bank 0");
    check(answer_worst_wait <= 4, $sformatf("walk answer waited %0d cycles", answer_worst_wait));
    check(answer_worst_wait == 4, "the longest answer wait was not reached");
    hot_bank         = -1;
    active_ports     = PORTS;
    answer_home      = -1;
    open_every_other = 1'b0;
    drain();
  endtask

  task automatic drain();
    miss_percent   = 0;
    close_percent  = 0;
    answer_percent = 0;
    run(3 * BOUND);
    check(outstanding.size() == 0, $sformatf("%0d requests never granted", outstanding.size()));
  endtask

  // Latency, throughput, random rounds with resets, the urgent hold, and
  // the stress rounds on request.
  task automatic run_standard();
    // one request in the first cycle after reset, alone in the block
    directed_port = 3;
    directed_bank = BANKS - 1;
    wait (rst_n === 1'b1);
    run(20);
    check(latency_seen == 4, $sformatf(
          "lone request reached its bank %0d cycles after the miss", latency_seen));
    drain();

    // saturating uniform traffic with every bank open
    miss_percent = 100;
    run(100);
    window_grants = 0;
    window_cycles = 0;
    worst_wait = 0;
    run(4000);
    $display("sched: throughput %0d grants in %0d cycles, %.3f per cycle, worst wait %0d cycles",
             window_grants, window_cycles, real'(window_grants) / real'(window_cycles), worst_wait);
    // the throughput target is stated for the full-size block
    if (PORTS == 16 && BANKS == 4) begin
      check(real'(window_grants) / real'(window_cycles) >= 3.4,
            "throughput below 3.4 grants per cycle");
    end
    drain();

    // Random traffic, closures, walk answers and resets in mid-traffic. The
    // offered load stays below what the banks take, where the grant bound holds.
    for (int round = 0; round < 8; round++) begin
      miss_percent = $urandom_range(20, 5);
      close_percent = $urandom_range(10, 0);
      answer_percent = $urandom_range(20, 0);
      prefetch_percent = $urandom_range(30, 0);
      run_round(round);
      reset_for($urandom_range(4, 1), 1'b1);
    end
    $display("sched: %0d walk answers placed, %0d open slots masked for a fill's write",
             fills_placed, write_slots_masked);
    check(write_slots_masked > 0, "no open slot masked for the write of a fill");
    drain();

    // urgent requests at one bank without end, walk answers waiting for it
    run_hold();

    // Saturating traffic with closed slots, and every port on one bank. The
    // grant bound is not guaranteed here, so these run only on request.
    if ($test$plusargs("stress")) begin
      for (int round = 0; round < 4; round++) begin
        miss_percent = 100;
        close_percent = $urandom_range(20, 5);
        answer_percent = $urandom_range(40, 5);
        prefetch_percent = $urandom_range(30, 0);
        run_round(round);
      end
      drain();
      miss_percent = 100;
      hot_bank = 0;
      run_round(4);
      hot_bank = -1;
      drain();
      $display("sched: %0d cycles a walk answer waited for an urgent lookup", answers_held);
      check(answers_held > 0, "no walk answer waited for an urgent lookup");
    end
  endtask

  initial begin
    cycle = 0;
    checks = 0;
    failures = 0;
    grants = 0;
    worst_wait = 0;
    fills_placed = 0;
    write_slots_masked = 0;
    answers_held = 0;
    answer_wait = 0;
    answer_slots_seen = 0;
    answer_worst_wait = 0;
    answer_worst_slots = 0;
    urgent_cycles = 0;
    hot_grants = 0;
    hot_worst_wait = 0;
    active_ports = PORTS;
    answer_home = -1;
    open_every_other = 1'b0;
    requests_dropped_by_reset = 0;
    next_id = 1;
    checking = 1'b0;
    miss_percent = 0;
    close_percent = 0;
    answer_percent = 0;
    prefetch_percent = 0;
    hot_bank = -1;
    hot_percent = 100;
    sweep = 1'b0;
    reset_burst = 1'b0;
    reset_hold = 3;
    directed_port = -1;
    latency_id = -1;
    latency_seen = -1;
    for (int p = 0; p < PORTS; p++) credits[p] = DEPTH;
    rst_n = 1'b0;
    miss_valid = '0;
    miss = '0;
    slot_open = '0;
    slot_open_next = '1;
    walk_ans_valid = 1'b0;
    walk_ans = '0;

    // Misses on every port after a reset, nearly half for one bank, while
    // the banks sweep. The bank cannot take them within the grant bound, so
    // the case runs alone and its failure excuses no other check.
    if ($test$plusargs("sweep")) begin
      wait (rst_n === 1'b1);
      run_sweep();
    end else begin
      run_standard();
    end

    $display("sched: %0d grants, %0d requests dropped by resets", grants,
             requests_dropped_by_reset);
    $display("sched: %0d passed, %0d failed", checks - failures, failures);
    $finish;
  end

endmodule
