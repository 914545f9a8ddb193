  // WALK ANSWER PLACEMENT AGAINST BANK TRAFFIC
  localparam bit [63:0] PLACE_HOT_VA = 64'h0000_0000_6000_0000;
  localparam bit [63:0] PLACE_COLD_VA = 64'h0000_0000_7000_0000;
  localparam bit [63:0] PLACE_SV48_VA = 64'h0000_0080_0000_0000;
  localparam int PLACE_HOT_PAGES = 1024;
  localparam int PLACE_ROUNDS = 40;
  localparam int PLACE_ROUND_PAGES = 2 * NUM_BANKS;
  localparam int PLACE_ROUND_CYCLES = 80;
  localparam int PLACE_SPAN = 3 * PLACE_ROUND_PAGES;  // first offers of a round this close count as together
  localparam int PLACE_BANK_HOT = 256;
  localparam int PLACE_BANK_SINGLE_COLD = 320;
  localparam int PLACE_BANK_FULL_COLD = 400;
  localparam int PLACE_CLOSED_RUN = 4;  // longest run of closed slots while the tracker's intake is open
  // One request per port: U + S + 1 + P * (2C + 3) with C = PLACE_CLOSED_RUN
  localparam int PLACE_ONE_REQUEST_BOUND = 19 + NUM_PORTS * (2 * PLACE_CLOSED_RUN + 3);
  localparam int PLACE_RANDOM_PAGES = 512;
  localparam int PLACE_RANDOM_HOT = 128;
  localparam int PLACE_RANDOM_PER_PORT = 400;

  bit              place_active;        // placement checks run
  bit              place_runs_open;     // closed runs of the bank slots are measured
  bit              place_hot_bound;     // L2 hits are held to the Targets table's answer time
  longint unsigned place_cycle;
  bit              place_hot[longint unsigned];
  longint unsigned place_accept[NUM_PORTS][TAGS];
  bit              place_accept_hot[NUM_PORTS][TAGS];
  longint unsigned place_first_offer[longint unsigned];
  int              place_takes;
  int              place_accepted;
  int              place_answered;
  int              place_hot_answers;   // hot lookups answered past the L1
  int              place_hot_max;
  int              place_hot_late;
  int              place_cold_answers;
  int              place_cold_max;
  int              place_closed_run[NUM_BANKS];
  int              place_closed_max[NUM_BANKS];
  int              place_bank_lookups[NUM_BANKS];

  // Registered view of the last cycle
  logic                 place_taken_r;
  walk_ans_t            place_taken_ans_r;
  logic                 place_offer_r;
  logic [NUM_BANKS-1:0] place_open_r;
  logic [NUM_BANKS-1:0] place_write_r;

  function automatic longint unsigned place_key(bit [ASID_W-1:0] asid, bit [VPN_W-1:0] vpn);
    return (longint'(asid) << VPN_W) | longint'(vpn);
  endfunction

  function automatic void place_reset();
    place_taken_r = 1'b0;
    place_offer_r = 1'b0;
    place_open_r = '0;
    place_write_r = '0;
    foreach (place_closed_run[bank]) place_closed_run[bank] = 0;
  endfunction

  function automatic void place_open_counts();
    place_hot_answers = 0;
    place_hot_max = 0;
    place_hot_late = 0;
    place_cold_answers = 0;
    place_cold_max = 0;
    foreach (place_closed_max[bank]) place_closed_max[bank] = 0;
    foreach (place_bank_lookups[bank]) place_bank_lookups[bank] = 0;
  endfunction

`ifndef GATE_NETLIST
  function automatic void place_step();
    logic [NUM_BANKS-1:0] fills;
    int unsigned home;
    fills = dut.bank_fill_valid;

    // Offer and its home bank
    if (dut.walk_ans_valid) begin
      longint unsigned key;
      home = int'(dut.walk_ans.tag.vpn) % NUM_BANKS;
      if (dut.walk_ans.bank != NUM_BANKS'(1) << home)
        sb.fail($sformatf("cycle %0d: walk answer of entry %0d page %h carries bank %b, home bank %0d",
                          place_cycle, dut.walk_ans.entry, dut.walk_ans.tag.vpn, dut.walk_ans.bank, home));
      key = place_key(dut.walk_ans.tag.asid, dut.walk_ans.tag.vpn);
      if (!place_offer_r && !place_first_offer.exists(key)) place_first_offer[key] = place_cycle;
    end

    // A taken answer is the next cycle's fill at its home bank, unchanged
    if (place_taken_r) begin
      home = int'(place_taken_ans_r.tag.vpn) % NUM_BANKS;
      if (fills != NUM_BANKS'(1) << home || dut.bank_fill != place_taken_ans_r)
        sb.fail($sformatf("cycle %0d: walk answer of entry %0d page %h taken, fill valid %b entry %0d page %h, expected bank %0d with the taken answer",
                          place_cycle, place_taken_ans_r.entry, place_taken_ans_r.tag.vpn, fills,
                          dut.bank_fill.entry, dut.bank_fill.tag.vpn, home));
      else sb.pass();
    end else if (fills != '0) begin
      sb.fail($sformatf("cycle %0d: fill valid %b entry %0d page %h without a walk answer taken", place_cycle, fills,
                        dut.bank_fill.entry, dut.bank_fill.tag.vpn));
    end

    // Slots: offered, one use each, nothing in a write slot
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bit used;
      used = dut.bank_lookup_valid[bank] || fills[bank];
      if (used && !place_open_r[bank])
        sb.fail($sformatf("cycle %0d: bank %0d gets a lookup or fill in a slot it did not offer", place_cycle, bank));
      if (dut.bank_lookup_valid[bank]) place_bank_lookups[bank]++;
      if (dut.bank_lookup_valid[bank] && fills[bank])
        sb.fail($sformatf("cycle %0d: bank %0d gets a lookup and a fill in one slot", place_cycle, bank));
      if (used && place_write_r[bank])
        sb.fail($sformatf("cycle %0d: bank %0d gets a %s in the write slot of the fill before it", place_cycle, bank,
                          fills[bank] ? "fill" : "lookup"));
      if (!place_runs_open) place_closed_run[bank] = 0;
      else if (dut.slot_open[bank]) place_closed_run[bank] = 0;
      else begin
        place_closed_run[bank]++;
        if (place_closed_run[bank] > place_closed_max[bank]) place_closed_max[bank] = place_closed_run[bank];
      end
    end

    place_write_r = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++)
      place_write_r[bank] = fills[bank] && dut.bank_fill.result.fault == FAULT_NONE;
    place_open_r = dut.slot_open;
    place_taken_r = dut.walk_ans_valid && dut.walk_ans_ready;
    place_taken_ans_r = dut.walk_ans;
    place_offer_r = dut.walk_ans_valid && !dut.walk_ans_ready;
    if (place_taken_r) place_takes++;
  endfunction
`endif

  // Answer times at the ports: hot pages are L2 hits, the rest walk
  function automatic void place_ports();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (answer_valid[port]) begin
        int tag;
        int latency;
        tag = answer[port].tag;
        latency = int'(place_cycle - place_accept[port][tag]);
        place_answered++;
        if (latency > L1_HIT_CYCLES) begin
          if (place_accept_hot[port][tag]) begin
            place_hot_answers++;
            if (latency > place_hot_max) place_hot_max = latency;
            if (place_hot_bound && latency > L2_HIT_ANSWER_BOUND) begin
              place_hot_late++;
              sb.fail($sformatf("cycle %0d: port %0d tag %0d L2 hit answered %0d cycles after acceptance, bound %0d",
                                place_cycle, port, tag, latency, L2_HIT_ANSWER_BOUND));
            end
          end else begin
            place_cold_answers++;
            if (latency > place_cold_max) place_cold_max = latency;
          end
        end
      end
      if (lookup_valid[port] && lookup_ready[port]) begin
        place_accept[port][lookup[port].tag] = place_cycle;
        place_accept_hot[port][lookup[port].tag] = place_hot.exists(page_key(lookup[port].ctx, lookup[port].vaddr));
        place_accepted++;
      end
    end
  endfunction

  always @(posedge clk) begin
    place_cycle++;
    if (!rst_n) begin
      place_reset();
    end else if (place_active) begin
`ifndef GATE_NETLIST
      place_step();
`endif
      place_ports();
    end
  end

  // SHARED STEPS
  function automatic ctx_t place_world(bit [ASID_W-1:0] asid, mode_e mode, bit [63:0] base, int pages, int stride,
                                       bit [43:0] frame);
    ctx_t ctx;
    ctx = world.new_ctx(0, mode, asid, null);
    for (int i = 0; i < pages; i++)
      void'(world.map_leaf(ctx, null, base + 64'(i * stride) * 4096, 0, make_pte(frame + 44'(i), PTE_LEAF_ALL)));
    return ctx;
  endfunction

  function automatic void place_mark_hot(ctx_t ctx, bit [63:0] base, int pages, int stride);
    for (int i = 0; i < pages; i++) place_hot[page_key(ctx, base + 64'(i * stride) * 4096)] = 1;
  endfunction

  function automatic tb_traffic place_hot_traffic(ctx_t ctx, bit [63:0] base, int pages, int stride);
    tb_traffic hot;
    hot = new();
    for (int i = 0; i < pages; i++) hot.add(ctx, base + 64'(i * stride) * 4096, 0);
    hot.store_percent = 0;
    hot.amo_percent = 0;
    hot.attribute_percent = 0;
    hot.prefetch_percent = 0;
    hot.user_percent = 100;
    return hot;
  endfunction

  // Walk answer figures of tb_top_props since a snapshot
  typedef struct {
    int taken;
    int timed;
    int passed_slot;
    int failures;
    int followed;
  } place_offers_t;

  function automatic place_offers_t place_offers();
    place_offers_t offers;
    offers = '{default: 0};
`ifndef GATE_NETLIST
    offers.taken = u_props.offers_taken;
    offers.timed = u_props.offers_timed;
    offers.passed_slot = u_props.offers_after_passed_slot;
    offers.failures = u_props.answer_rule_failures;
    offers.followed = u_props.followed_grants;
`endif
    return offers;
  endfunction

  function automatic void place_check_offers(string name, place_offers_t since, int least_taken, int least_timed);
    place_offers_t now;
    now = place_offers();
`ifndef GATE_NETLIST
    $display("%s: %0d walk answers placed, %0d with the home bank open every other cycle, %0d after letting a usable slot pass, longest offer %0d cycles, %0d rule failures, %0d grants while an urgent request waited",
             name, now.taken - since.taken, now.timed - since.timed, now.passed_slot - since.passed_slot,
             u_props.offer_cycles_max, now.failures - since.failures,
             now.followed - since.followed);
    sb.check(now.taken - since.taken >= least_taken && now.timed - since.timed >= least_timed,
             $sformatf("%s: %0d walk answers placed, %0d timed, at least %0d and %0d needed", name,
                       now.taken - since.taken, now.timed - since.timed, least_taken, least_timed));
`else
    sb.fail($sformatf("%s: the placement checks need the unit nets, which a netlist does not have", name));
`endif
  endfunction

  function automatic void place_report(string name);
    $display("%s: %0d lookups accepted, %0d answered; L2 hits past the L1 %0d, longest %0d cycles (%0d over %0d%s); other lookups past the L1 %0d, longest %0d cycles",
             name, place_accepted, place_answered, place_hot_answers, place_hot_max, place_hot_late,
             L2_HIT_ANSWER_BOUND, place_hot_bound ? "" : ", not a bound under this load", place_cold_answers,
             place_cold_max);
    $display("%s: lookups at each bank %p, longest run of closed slots by bank %p, %0d walk answers taken", name,
             place_bank_lookups, place_closed_max, place_takes);
  endfunction

  // Every lookup answered once, and the pages each walked once
  task automatic place_finish(string name, ctx_t ctx, bit [63:0] cold[$]);
    int walked_once;
    sb.check(place_accepted == place_answered,
             $sformatf("%s: %0d lookups accepted, %0d answered", name, place_accepted, place_answered));
`ifndef GATE_NETLIST
    walked_once = 0;
    foreach (cold[i]) begin
      int count;
      count = walk_monitor().walks_of(ctx, cold[i]);
      if (count == 1) walked_once++;
      else sb.fail($sformatf("%s: cold page %h walked %0d times", name, cold[i], count));
    end
    $display("%s: %0d of %0d cold pages walked once", name, walked_once, cold.size());
    check_walks(name, 0);
`endif
  endtask

  // ANSWERS FOR EVERY BANK TOGETHER UNDER THE THROUGHPUT LOAD
  // Every port offers uniform random L2 hits. Each round, eight ports look up
  // two cold pages of every bank in one cycle, and memory answers in a fixed
  // time, so the walk answers reach the scheduler within a few cycles.
  task automatic test_place_banks();
    ctx_t ctx;
    tb_traffic hot;
    bit [63:0] cold[$];
    place_offers_t since_start;
    int together;
    string spans;
    ctx = place_world(16'h0181, MODE_SV39, PLACE_HOT_VA, PLACE_HOT_PAGES, 1, 44'h00_0380_0000);
    for (int i = 0; i <= PLACE_ROUNDS * PLACE_ROUND_PAGES; i++) begin
      void'(world.map_leaf(ctx, null, PLACE_COLD_VA + 64'(i) * 4096, 0,
                           make_pte(44'h00_0390_0000 + 44'(i), PTE_LEAF_ALL)));
      if (i < PLACE_ROUNDS * PLACE_ROUND_PAGES) cold.push_back(PLACE_COLD_VA + 64'(i) * 4096);
    end
    hot = place_hot_traffic(ctx, PLACE_HOT_VA, PLACE_HOT_PAGES, 1);
    axi.latency = 20;
    axi.jitter = 0;
    axi.out_of_order = 0;
    enforce_walks();
    walk_answer_checks = 1;
    place_active = 1;
    reset_block(5);
    warm(ctx, PLACE_HOT_VA, PLACE_HOT_PAGES);
    // The upper levels of the cold region into the walk caches
    send(0, make_req(ctx, PLACE_COLD_VA + 64'(PLACE_ROUNDS * PLACE_ROUND_PAGES) * 4096, ACCESS_LOAD));
    drain(2000);
    place_mark_hot(ctx, PLACE_HOT_VA, PLACE_HOT_PAGES, 1);
    place_hot_bound = 1;

    // Load and rounds
    foreach (agents[port]) begin
      agents[port].traffic = hot;
      agents[port].budget = 1000000;
      agents[port].idle_percent = 0;
    end
    wait_cycles(300);
    since_start = place_offers();
    place_open_counts();
    place_runs_open = 1;
    misses.open_window();
    window_open = 1;
    for (int round = 0; round < PLACE_ROUNDS; round++) begin
      @(negedge clk);
      for (int i = 0; i < PLACE_ROUND_PAGES; i++)
        send((2 * i + round) % NUM_PORTS, make_req(ctx, cold[round * PLACE_ROUND_PAGES + i] + 64'($urandom_range(4095)),
                                                   (2 * i + round) % 2 ? ACCESS_FETCH : ACCESS_LOAD));
      wait_cycles(PLACE_ROUND_CYCLES - 1);
    end
    window_open = 0;
    place_runs_open = 0;
    misses.close_window(cycle, GRANT_BOUND);
    foreach (agents[port]) agents[port].budget = 0;
    drain(20000);

    // Queue to bank within the grant bound, every hit within its answer bound
    $display("place_banks: %0d requests granted, longest wait from queue to bank %0d cycles (mean %0.1f), %0d over %0d, %0d unmatched",
             misses.grants, misses.max_wait, misses.mean_wait(), misses.over_bound, GRANT_BOUND, misses.unmatched);
    sb.check(misses.grants != 0 && misses.unmatched == 0 && misses.max_wait <= GRANT_BOUND,
             $sformatf("place_banks: longest wait from queue to bank %0d cycles over %0d grants (%0d unmatched), bound %0d",
                       misses.max_wait, misses.grants, misses.unmatched, GRANT_BOUND));
    sb.check(place_hot_answers > 1000,
             $sformatf("place_banks: only %0d L2 hits past the L1 were timed", place_hot_answers));

    // The answers of each round met at the scheduler
    together = 0;
    for (int round = 0; round < PLACE_ROUNDS; round++) begin
      longint unsigned first;
      longint unsigned last;
      bit complete;
      first = '1;
      last = 0;
      complete = 1;
      for (int i = 0; i < PLACE_ROUND_PAGES; i++) begin
        longint unsigned key;
        key = place_key(ctx.asid, cold[round * PLACE_ROUND_PAGES + i][PAGE_OFFSET_W +: VPN_W]);
        if (!place_first_offer.exists(key)) begin
          complete = 0;
          sb.fail($sformatf("place_banks: round %0d page %h never offered by the tracker", round,
                            cold[round * PLACE_ROUND_PAGES + i]));
        end else begin
          if (place_first_offer[key] < first) first = place_first_offer[key];
          if (place_first_offer[key] > last) last = place_first_offer[key];
        end
      end
      if (complete) begin
        spans = {spans, $sformatf(" %0d", last - first)};
        if (last - first <= PLACE_SPAN) together++;
      end
    end
    $display("place_banks: first offers of each round's %0d answers span%s cycles, %0d rounds within %0d",
             PLACE_ROUND_PAGES, spans, together, PLACE_SPAN);
    sb.check(together * 2 >= PLACE_ROUNDS,
             $sformatf("place_banks: %0d of %0d rounds offered their answers within %0d cycles, at least half needed",
                       together, PLACE_ROUNDS, PLACE_SPAN));
    place_check_offers("place_banks", since_start, PLACE_ROUNDS * PLACE_ROUND_PAGES, PLACE_ROUNDS * PLACE_ROUND_PAGES / 2);
    place_report("place_banks");
    place_finish("place_banks", ctx, cold);
  endtask

  // ONE BANK SHARED BY L2 HITS AND WALK ANSWERS
  // Every page is on bank 0. Instruction ports walk cold pages back to back
  // while the other ports hit in the L2, first with one lookup per port,
  // where the one-request bound applies, then with every MSHR busy.
  task automatic test_place_one_bank();
    ctx_t ctx;
    tb_traffic hot;
    bit [63:0] cold[$];
    place_offers_t since_start;
    int sent;
    int waited;
    int stride;
    stride = NUM_BANKS;
    ctx = place_world(16'h0182, MODE_SV39, PLACE_HOT_VA, PLACE_BANK_HOT, stride, 44'h00_03A0_0000);
    for (int i = 0; i < PLACE_BANK_SINGLE_COLD + PLACE_BANK_FULL_COLD + 1; i++) begin
      void'(world.map_leaf(ctx, null, PLACE_COLD_VA + 64'(i * stride) * 4096, 0,
                           make_pte(44'h00_03B0_0000 + 44'(i), PTE_LEAF_ALL)));
      if (i != 0) cold.push_back(PLACE_COLD_VA + 64'(i * stride) * 4096);
    end
    hot = place_hot_traffic(ctx, PLACE_HOT_VA, PLACE_BANK_HOT, stride);
    axi.latency = 2;
    axi.jitter = 4;
    enforce_walks();
    walk_answer_checks = 1;
    place_active = 1;
    no_answer_cycles = 4000;
    reset_block(5);
    for (int i = 0; i < PLACE_BANK_HOT; i++)
      send(2 * (i % NUM_CORES), make_req(ctx, PLACE_HOT_VA + 64'(i * stride) * 4096, ACCESS_LOAD));
    send(1, make_req(ctx, PLACE_COLD_VA, ACCESS_FETCH));
    drain(20000);
    place_mark_hot(ctx, PLACE_HOT_VA, PLACE_BANK_HOT, stride);

    // One lookup per port: data ports hit, instruction ports walk
    foreach (agents[port]) agents[port].max_outstanding = 1;
    for (int port = 0; port < NUM_PORTS; port += 2) begin
      agents[port].traffic = hot;
      agents[port].budget = 1000000;
      agents[port].idle_percent = 0;
    end
    since_start = place_offers();
    place_open_counts();
    place_runs_open = 1;
    misses.open_window();
    sent = 0;
    waited = 0;
    while (sent < PLACE_BANK_SINGLE_COLD && waited < 40000) begin
      for (int port = 1; port < NUM_PORTS; port += 2)
        if (sent < PLACE_BANK_SINGLE_COLD && agents[port].items.num() == 0 && !agents[port].presenting &&
            agents[port].busy == 0) begin
          send(port, make_req(ctx, cold[sent] + 64'($urandom_range(4095)), ACCESS_FETCH));
          sent++;
        end
      @(negedge clk);
      waited++;
    end
    foreach (agents[port]) agents[port].budget = 0;
    drain(20000);
    place_runs_open = 0;
    misses.close_window(cycle, PLACE_ONE_REQUEST_BOUND);
    $display("place_one_bank one lookup per port: %0d requests granted, longest wait from queue to bank %0d cycles (mean %0.1f), %0d over %0d",
             misses.grants, misses.max_wait, misses.mean_wait(), misses.over_bound, PLACE_ONE_REQUEST_BOUND);
    sb.check(misses.grants != 0 && misses.unmatched == 0 && misses.max_wait <= PLACE_ONE_REQUEST_BOUND,
             $sformatf("place_one_bank: one lookup per port, longest wait from queue to bank %0d cycles, bound %0d (%0d unmatched)",
                       misses.max_wait, PLACE_ONE_REQUEST_BOUND, misses.unmatched));
    sb.check(place_closed_max[0] <= PLACE_CLOSED_RUN,
             $sformatf("place_one_bank: one lookup per port, bank 0 closed %0d cycles in a row, at most %0d with the tracker's intake open",
                       place_closed_max[0], PLACE_CLOSED_RUN));
    sb.check(place_hot_answers > 1000,
             $sformatf("place_one_bank: only %0d L2 hits past the L1 with one lookup per port", place_hot_answers));
    place_check_offers("place_one_bank one lookup per port", since_start, PLACE_BANK_SINGLE_COLD, PLACE_BANK_SINGLE_COLD / 2);
    place_report("place_one_bank one lookup per port");
    check_followed("place_one_bank one lookup per port", since_start);

    // Every MSHR busy: twelve ports hit, four walk
    foreach (agents[port]) agents[port].max_outstanding = TAGS;
    for (int port = 0; port < NUM_PORTS - 4; port++) begin
      agents[port].traffic = hot;
      agents[port].budget = 1000000;
      agents[port].idle_percent = 0;
    end
    since_start = place_offers();
    place_open_counts();
    place_runs_open = 1;
    misses.open_window();
    waited = 0;
    while (sent < PLACE_BANK_SINGLE_COLD + PLACE_BANK_FULL_COLD && waited < 40000) begin
      for (int port = NUM_PORTS - 4; port < NUM_PORTS; port++)
        if (sent < PLACE_BANK_SINGLE_COLD + PLACE_BANK_FULL_COLD && agents[port].items.num() == 0 &&
            agents[port].busy < L1_MSHRS) begin
          send(port, make_req(ctx, cold[sent] + 64'($urandom_range(4095)), port % 2 ? ACCESS_FETCH : ACCESS_LOAD));
          sent++;
        end
      @(negedge clk);
      waited++;
    end
    foreach (agents[port]) agents[port].budget = 0;
    drain(20000);
    place_runs_open = 0;
    misses.close_window(cycle, GRANT_BOUND);
    $display("place_one_bank every MSHR busy: %0d requests granted, longest wait from queue to bank %0d cycles, %0d over %0d (no bound is stated for this load)",
             misses.grants, misses.max_wait, misses.over_bound, GRANT_BOUND);
    sb.check(sent == PLACE_BANK_SINGLE_COLD + PLACE_BANK_FULL_COLD,
             $sformatf("place_one_bank: %0d of %0d cold lookups sent", sent,
                       PLACE_BANK_SINGLE_COLD + PLACE_BANK_FULL_COLD));
    sb.check(place_closed_max[0] <= PLACE_CLOSED_RUN,
             $sformatf("place_one_bank: every MSHR busy, bank 0 closed %0d cycles in a row, at most %0d with the tracker's intake open",
                       place_closed_max[0], PLACE_CLOSED_RUN));
    place_check_offers("place_one_bank every MSHR busy", since_start, PLACE_BANK_FULL_COLD, PLACE_BANK_FULL_COLD / 2);
    place_report("place_one_bank every MSHR busy");
    check_followed("place_one_bank every MSHR busy", since_start);
    place_finish("place_one_bank", ctx, cold);
  endtask

  // The urgent rule and the answer hold must both have been in play
  function automatic void check_followed(string name, place_offers_t since);
    place_offers_t now;
    now = place_offers();
`ifndef GATE_NETLIST
    sb.check(now.followed - since.followed > 0 && now.passed_slot - since.passed_slot > 0,
             $sformatf("%s: %0d grants with an urgent request waiting and %0d answers held past a usable slot, both needed",
                       name, now.followed - since.followed, now.passed_slot - since.passed_slot));
`endif
  endfunction

  // SEEDED RANDOM TRAFFIC LEANING ON ONE BANK
  // Hits and misses of two address spaces, most of them on one bank, with
  // memory back-pressure, address and ASID-wide fences and leaves changed
  // under covering fences.
  task automatic test_place_random();
    ctx_t spaces[2];
    bit [63:0] bases[2];
    int skew_bank;
    int skew_percent;
    int hot_percent;
    int sent[NUM_PORTS];
    int limit[NUM_PORTS];
    int total;
    int waited;
    int next_fence;
    int fences;
    int changes;
    place_offers_t since_start;
    bases[0] = PLACE_HOT_VA;
    bases[1] = PLACE_SV48_VA;
    spaces[0] = place_world(16'h0183, MODE_SV39, bases[0], PLACE_RANDOM_PAGES, 1, 44'h00_03C0_0000);
    spaces[1] = place_world(16'h0184, MODE_SV48, bases[1], PLACE_RANDOM_PAGES, 1, 44'h00_03D0_0000);
    skew_bank = $urandom_range(NUM_BANKS - 1);
    skew_percent = 60 + $urandom_range(25);
    hot_percent = 70 + $urandom_range(20);
    axi.latency = 10 + $urandom_range(30);
    axi.jitter = $urandom_range(30);
    axi.ar_ready_percent = 40 + $urandom_range(60);
    axi.r_valid_percent = 40 + $urandom_range(60);
    axi.out_of_order = 1'($urandom);
    foreach (limit[port]) limit[port] = 2 + $urandom_range(L1_MSHRS - 2);
    $display("place_random: bank %0d takes %0d %% of the lookups, %0d %% hot, memory %0d + %0d cycles, AR ready %0d %%, R valid %0d %%, out of order %0d, outstanding limits %p",
             skew_bank, skew_percent, hot_percent, axi.latency, axi.jitter, axi.ar_ready_percent, axi.r_valid_percent,
             axi.out_of_order, limit);
    enforce_walks();
    walk_answer_checks = 1;
    place_active = 1;
    reset_block(5);
    foreach (spaces[s]) begin
      for (int i = 0; i < PLACE_RANDOM_HOT; i++)
        send(2 * (i % NUM_CORES), make_req(spaces[s], bases[s] + 64'(i) * 4096, ACCESS_LOAD));
    end
    drain(40000);

    // Traffic and fences
    since_start = place_offers();
    place_open_counts();
    place_runs_open = 1;
    foreach (sent[port]) sent[port] = 0;
    total = 0;
    waited = 0;
    fences = 0;
    changes = 0;
    next_fence = 100 + $urandom_range(300);
    while (total < NUM_PORTS * PLACE_RANDOM_PER_PORT && waited < 200000) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        int space;
        int bank;
        int index;
        access_e access;
        if (sent[port] >= PLACE_RANDOM_PER_PORT || agents[port].items.num() != 0 || agents[port].presenting ||
            agents[port].busy >= limit[port] || $urandom_range(99) < 5)
          continue;
        space = $urandom_range(1);
        bank = $urandom_range(99) < skew_percent ? skew_bank : $urandom_range(NUM_BANKS - 1);
        if ($urandom_range(99) < hot_percent) index = NUM_BANKS * $urandom_range(PLACE_RANDOM_HOT / NUM_BANKS - 1) + bank;
        else index = NUM_BANKS * $urandom_range(PLACE_RANDOM_HOT / NUM_BANKS, PLACE_RANDOM_PAGES / NUM_BANKS - 1) + bank;
        if (port % 2) access = ACCESS_FETCH;
        else access = $urandom_range(99) < 30 ? ACCESS_STORE : ACCESS_LOAD;
        send(port, make_req(spaces[space], bases[space] + 64'(index) * 4096 + 64'($urandom_range(4095)), access));
        sent[port]++;
        total++;
      end
      if (waited == next_fence) begin
        int core;
        int kind;
        core = $urandom_range(NUM_CORES - 1);
        kind = $urandom_range(9);
        if (fencers[core].idle()) begin
          int space;
          int index;
          space = $urandom_range(1);
          index = NUM_BANKS * $urandom_range(PLACE_RANDOM_PAGES / NUM_BANKS - 1) +
                  ($urandom_range(1) ? skew_bank : $urandom_range(NUM_BANKS - 1));
          if (kind < 4) begin
            void'(fencers[core].items.try_put(make_fence(FENCE_SFENCE_VMA, 1, bases[space] + 64'(index) * 4096, 1,
                                                         spaces[space].asid, 0, 0)));
          end else if (kind < 5) begin
            void'(fencers[core].items.try_put(make_fence(FENCE_SFENCE_VMA, 0, 0, 1, spaces[space].asid, 0, 0)));
          end else begin
            leaf_rec_t leaf;
            leaf = world.leaves[space * PLACE_RANDOM_PAGES + index];
            mem.write(leaf.addr, mutate(mem.read(leaf.addr)), leaf.scope);
            void'(fencers[core].items.try_put(covering_fence(leaf, $urandom_range(1))));
            changes++;
          end
          fences++;
        end
        next_fence = waited + 80 + $urandom_range(240);
      end
      @(negedge clk);
      waited++;
    end
    wait_fences(4000);
    drain(40000);
    place_runs_open = 0;

    sb.check(total == NUM_PORTS * PLACE_RANDOM_PER_PORT,
             $sformatf("place_random: %0d of %0d lookups sent in %0d cycles", total, NUM_PORTS * PLACE_RANDOM_PER_PORT,
                       waited));
    $display("place_random: %0d lookups in %0d cycles, %0d fences, %0d of them after a changed leaf", total, waited,
             fences, changes);
    place_check_offers("place_random", since_start, 300, 150);
    place_report("place_random");
    foreach (place_bank_lookups[bank])
      sb.check(bank == skew_bank || place_bank_lookups[bank] < place_bank_lookups[skew_bank],
               $sformatf("place_random: bank %0d took %0d lookups, the skewed bank %0d only %0d", bank,
                         place_bank_lookups[bank], skew_bank, place_bank_lookups[skew_bank]));
    sb.check(place_accepted == place_answered,
             $sformatf("place_random: %0d lookups accepted, %0d answered", place_accepted, place_answered));
`ifndef GATE_NETLIST
    check_walks("place_random", 0);
`endif
  endtask
