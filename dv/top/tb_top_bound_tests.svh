  // GRANT BOUND UNDER OTHER TRAFFIC
  localparam bit [63:0] BOUND_ONE_BANK_VA = 64'h0000_0000_3000_0000;
  localparam bit [63:0] BOUND_SWEEP_VA = 64'h0000_0000_4000_0000;
  localparam bit [63:0] BOUND_ROUNDS_VA = 64'h0000_0000_5000_0000;
  localparam int BOUND_ONE_BANK_PAGES = 64;
  localparam int BOUND_SWEEP_PAGES = L2_SETS * L2_WAYS * NUM_BANKS * 15 / 16;
  localparam int BOUND_SWEEP_CHANGED = 12;  // pages of each port, all in one bank
  localparam int BOUND_SWEEP_BANK = 1;
  localparam int BOUND_HELD_PERCENT = 80;
  localparam int BOUND_ROUNDS = 8;
  localparam int BOUND_ROUND_LOOKUPS = 96;

  int bound_answers;

  // Each lookup can need its bank twice, for its miss and for the fill of its
  // walk. The answer limit allows four cycles for each such use, as if every
  // lookup went to one bank, and 400 cycles for the walks.
  function automatic longint unsigned bound_answer_limit(int lookups);
    return longint'(8 * lookups + 400);
  endfunction

  function automatic void bound_open(int lookups);
    no_answer_cycles = bound_answer_limit(lookups);
    bound_answers = sb.answers;
    sb.open_window();
    misses.open_window();
    window_open = 1;
  endfunction

  function automatic void bound_close(string name, int lookups);
    window_open = 0;
    misses.close_window(cycle, GRANT_BOUND);
    sb.check(sb.answers - bound_answers == lookups,
             $sformatf("%s: %0d answers to %0d lookups", name, sb.answers - bound_answers, lookups));
    sb.check(sb.window_max_slow <= int'(no_answer_cycles),
             $sformatf("%s: a lookup answered after %0d cycles, over the limit of %0d", name, sb.window_max_slow,
                       no_answer_cycles));
    $display("%s: %0d lookups, longest wait from queue to bank %0d cycles (mean %0.1f, %0d over %0d), longest acceptance to answer %0d cycles, limit %0d",
             name, lookups, misses.max_wait, misses.mean_wait(), misses.over_bound, GRANT_BOUND, sb.window_max_slow,
             no_answer_cycles);
`ifndef GATE_NETLIST
    $display("%s: %0d grants to a bank that an urgent request waited for", name, u_props.followed_grants);
`endif
  endfunction

  // Sixteen loads on every port, all for bank 0, queued before reset ends so
  // that every port fills its MSHRs from the first cycle
  task automatic test_bound_one_bank();
    ctx_t ctx;
    int lookups;
    ctx = world.new_ctx(0, MODE_SV39, 16'h0071, null);
    for (int i = 0; i < BOUND_ONE_BANK_PAGES; i++)
      void'(world.map_leaf(ctx, null, BOUND_ONE_BANK_VA + 64'(i) * 64'h4000, 0,
                           make_pte(44'h00_0340_0000 + 44'(i), PTE_LEAF_ALL)));
    axi.latency = 2;
    axi.jitter = 4;
    lookups = 0;
    for (int i = 0; i < BOUND_ONE_BANK_PAGES; i++)
      for (int k = 0; k < 4; k++) begin
        send(i % NUM_PORTS, make_req(ctx, BOUND_ONE_BANK_VA + 64'((i + 7 * k) % BOUND_ONE_BANK_PAGES) * 64'h4000,
                                     ACCESS_LOAD));
        lookups++;
      end
    bound_open(lookups);
    reset_block(5);
    drain(20000);
    bound_close("bound_one_bank", lookups);
`ifndef GATE_NETLIST
    sb.check(u_props.followed_grants > 0, "bound_one_bank: no request became urgent, so the urgent rule was not checked");
`endif
  endtask

  // Full banks swept by an ASID-wide fence, then every port looks up its
  // changed pages as soon as the fence is done
  task automatic test_bound_after_sweep();
    ctx_t ctx;
    bit [55:0] leaf_addr[BOUND_SWEEP_PAGES];
    scope_t leaf_scope[BOUND_SWEEP_PAGES];
    int held[NUM_BANKS];
    int order[$];
    int lookups;
    ctx = world.new_ctx(0, MODE_SV39, 16'h0073, null);
    for (int i = 0; i < BOUND_SWEEP_PAGES; i++) begin
      leaf_addr[i] = world.map_leaf(ctx, null, BOUND_SWEEP_VA + 64'(i) * 4096, 0,
                                    make_pte(44'h00_0350_0000 + 44'(i), PTE_LEAF_ALL));
      leaf_scope[i] = world.leaves[$].scope;
    end
    axi.latency = 10;
    axi.jitter = 0;
    reset_block(5);

    // Fill, then look every page up from another port: a walk means the
    // bank did not keep it
    warm(ctx, BOUND_SWEEP_VA, BOUND_SWEEP_PAGES);
    for (int i = 0; i < BOUND_SWEEP_PAGES; i++) begin
      int port;
      port = 2 * (i % NUM_CORES) + 1;
      send(port, make_req(ctx, BOUND_SWEEP_VA + 64'(i) * 4096, ACCESS_FETCH));
    end
    drain(40000);
    foreach (held[bank]) held[bank] = 0;
    for (int i = 0; i < BOUND_SWEEP_PAGES; i++)
      if (walk_monitor().walks_of(ctx, BOUND_SWEEP_VA + 64'(i) * 4096) == 1) held[i % NUM_BANKS]++;
    foreach (held[bank]) begin
      $display("bound_after_sweep: bank %0d holds %0d of %0d entries", bank, held[bank], L2_SETS * L2_WAYS);
      sb.check(held[bank] * 100 >= BOUND_HELD_PERCENT * L2_SETS * L2_WAYS,
               $sformatf("bound_after_sweep: bank %0d holds %0d entries, under %0d %%", bank, held[bank],
                         BOUND_HELD_PERCENT));
    end

    // New frames for a dozen pages of each port
    for (int i = BOUND_SWEEP_BANK; i < BOUND_SWEEP_PAGES; i += NUM_BANKS) order.push_back(i);
    order.shuffle();
    sb.watch(cycle);
    for (int i = 0; i < BOUND_SWEEP_CHANGED * NUM_PORTS; i++) begin
      int page;
      page = order[i];
      mem.write(leaf_addr[page], make_pte(44'h00_0360_0000 + 44'(page), PTE_LEAF_ALL), leaf_scope[page]);
      sb.watched[page_key(ctx, BOUND_SWEEP_VA + 64'(page) * 4096)] = 1;
    end
    sb.watch_write_cycle = cycle;

    axi.latency = 2;
    axi.jitter = 4;
    void'(fencers[0].items.try_put(make_fence(FENCE_SFENCE_VMA, 0, 0, 1, ctx.asid, 0, 0)));
    wait_fences(2000);
    lookups = BOUND_SWEEP_CHANGED * NUM_PORTS;
    bound_open(lookups);
    for (int i = 0; i < lookups; i++) begin
      int port;
      port = i % NUM_PORTS;
      send(port, make_req(ctx, BOUND_SWEEP_VA + 64'(order[i]) * 4096 + 64'($urandom_range(4095)),
                          port % 2 ? ACCESS_FETCH : ACCESS_LOAD));
    end
    drain(20000);
    bound_close("bound_after_sweep", lookups);
    $display("bound_after_sweep: the fence took %0d cycles, %0d answers of the new mappings, %0d of the old",
             fencers[0].latencies[$], sb.watch_new, sb.watch_old);
    sb.check(sb.watch_new == lookups && sb.watch_old == 0,
             $sformatf("bound_after_sweep: %0d of %0d answers give the new mapping, %0d the old", sb.watch_new,
                       lookups, sb.watch_old));
    sb.watched.delete();
  endtask

  // Rounds of lookups of pages never looked up before, dealt to the ports in
  // turn. Even rounds spread over the banks and odd rounds go to one bank.
  task automatic test_bound_walk_rounds();
    ctx_t ctx;
    int lookups;
    ctx = world.new_ctx(0, MODE_SV39, 16'h0072, null);
    for (int round = 0; round < BOUND_ROUNDS; round++)
      for (int i = 0; i < BOUND_ROUND_LOOKUPS; i++)
        void'(world.map_leaf(ctx, null, bound_round_page(round, i), 0,
                             make_pte(44'h00_0370_0000 + 44'(round * BOUND_ROUND_LOOKUPS + i), PTE_LEAF_ALL)));
    axi.latency = 4;
    axi.jitter = 4;
    reset_block(5);
    lookups = BOUND_ROUNDS * BOUND_ROUND_LOOKUPS;
    bound_open(BOUND_ROUND_LOOKUPS);
    for (int round = 0; round < BOUND_ROUNDS; round++) begin
      @(negedge clk);
      for (int i = 0; i < BOUND_ROUND_LOOKUPS; i++) begin
        int port;
        port = i % NUM_PORTS;
        send(port, make_req(ctx, bound_round_page(round, i) + 64'($urandom_range(4095)),
                            port % 2 ? ACCESS_FETCH : ACCESS_LOAD));
      end
      drain(20000);
      wait_cycles($urandom_range(20));
    end
    bound_close("bound_walk_rounds", lookups);
`ifndef GATE_NETLIST
    begin
      int walked;
      walked = 0;
      for (int round = 0; round < BOUND_ROUNDS; round++)
        for (int i = 0; i < BOUND_ROUND_LOOKUPS; i++)
          if (walk_monitor().walks_of(ctx, bound_round_page(round, i)) != 0) walked++;
      sb.check(walked == lookups, $sformatf("bound_walk_rounds: %0d of %0d pages walked", walked, lookups));
    end
`endif
  endtask

  function automatic bit [63:0] bound_round_page(int round, int index);
    int page;
    if (round % 2 == 0) page = index;
    else page = index * NUM_BANKS + (round / 2) % NUM_BANKS;
    return BOUND_ROUNDS_VA + (64'(round * BOUND_ROUND_LOOKUPS * NUM_BANKS + page) << 12);
  endfunction
