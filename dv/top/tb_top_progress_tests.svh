  // WALK MONITOR
  tb_walk_monitor  walks;
  bit              walk_answer_checks;  // the walk-answer properties of tb_top_props are checked
  longint unsigned walk_monitor_cycle;

  function automatic tb_walk_monitor walk_monitor();
    if (walks == null) walks = new(sb);
    return walks;
  endfunction

  // Tracker intake, walk requests, answers leaving the tracker, fill reports
  // and broadcasts. Within one cycle the answers and walks are taken before
  // the misses, because a miss is compared in the cycle after its intake.
`ifndef GATE_NETLIST
  always @(posedge clk) begin
    tb_walk_monitor monitor;
    monitor = walk_monitor();
    walk_monitor_cycle++;
    if (!rst_n) begin
      monitor.abandon();
    end else begin
      for (int b = 0; b < NUM_BANKS; b++)
        if (dut.fill_report_valid[b])
          monitor.fill_report(int'(dut.fill_report[b].entry), dut.fill_report[b].dropped);
      if (dut.walk_ans_valid && dut.walk_ans_ready)
        monitor.answer(int'(dut.walk_ans.entry), walk_monitor_cycle);
      if (dut.walk_req_valid && dut.walk_req_ready)
        monitor.walk(int'(dut.walk_req.entry), dut.walk_req.ctx, dut.walk_req.vpn, walk_monitor_cycle);
      for (int b = 0; b < NUM_BANKS; b++)
        if (dut.bank_miss_valid[b] && dut.bank_miss_ready[b])
          monitor.miss(int'(dut.bank_miss[b].port), dut.bank_miss[b].miss.ctx, dut.bank_miss[b].miss.vpn,
                       walk_monitor_cycle);
      // Probe of the tracker's pending queue, which decides whether a late miss
      // may walk again
      monitor.decide(walk_monitor_cycle, !dut.u_miss_tracker.pending_empty);
      if (dut.inv_valid) monitor.broadcast(dut.inv.fence);
      progress_step();
    end
  end
`endif

  // Enforced walk rules and the least number of coalesced misses they must see
  function automatic void enforce_walks();
    tb_walk_monitor monitor;
    monitor = walk_monitor();
    monitor.enforce = 1;
  endfunction

  function automatic void check_walks(string name, int min_joins);
    tb_walk_monitor monitor;
    monitor = walk_monitor();
    $display("%s walks: %s", name, monitor.summary());
    sb.check(monitor.joins >= min_joins,
             $sformatf("%s: %0d misses joined a walk in flight, at least %0d needed to check coalescing",
                       name, monitor.joins, min_joins));
  endfunction

  // FORWARD PROGRESS UNDER UNRELATED BROADCASTS
  // Cores 0 to 6 fence pages and ASIDs that hold nothing of core 7, while
  // core 7's data port hits in the L2 and its instruction port walks cold
  // pages. A page stride of NUM_BANKS puts every page of core 7 and every
  // fenced address on bank 0.
  localparam bit [63:0] PROGRESS_HIT_VA = 64'h0000_0000_3000_0000;
  localparam bit [63:0] PROGRESS_FENCE_VA = 64'h0000_0000_5000_0000;
  localparam int PROGRESS_HIT_PAGES = 256;
  localparam int PROGRESS_FENCE_PAGES = 4096;
  localparam int PROGRESS_HIT_PORT = 2 * (NUM_CORES - 1);
  localparam int PROGRESS_WALK_PORT = 2 * (NUM_CORES - 1) + 1;
  localparam int PROGRESS_CYCLE_LIMIT = 150000;
  localparam bit [ASID_W-1:0] PROGRESS_HIT_ASID = 16'h0171;
  localparam bit [VMID_W-1:0] PROGRESS_OTHER_VMID = 14'h0B1;

  ctx_t            progress_hit_ctx;
  ctx_t            progress_walk_ctx;
  scope_t          progress_scopes[$];
  bit              progress_active;
  int              progress_stride;
  int              progress_walk_stride;
  lookup_req_t     progress_walk_pages[longint unsigned];
  int              progress_accepted[2];
  int              progress_answered[2];
  int              progress_fences_sent;
  int              progress_fence_kinds[6];

  function automatic void progress_step();
    if (!progress_active) return;
    for (int i = 0; i < 2; i++) begin
      int port;
      port = PROGRESS_HIT_PORT + i;
      if (lookup_valid[port] && lookup_ready[port]) begin
        progress_accepted[i]++;
        if (port == PROGRESS_WALK_PORT)
          progress_walk_pages[walk_key(lookup[port].ctx, lookup[port].vaddr[PAGE_OFFSET_W +: VPN_W])] =
              lookup[port];
      end
      if (answer_valid[port]) progress_answered[i]++;
    end
  endfunction

  function automatic bit [63:0] progress_hit_page(int index);
    return PROGRESS_HIT_VA + (64'(index * progress_stride) << 12);
  endfunction

  // Distinct pages of the walk region in a scrambled order
  function automatic bit [63:0] progress_walk_page(int index, int offset);
    int unsigned slots;
    slots = WALK_PAGES / progress_walk_stride;
    return WALK_VA + (64'(((longint'(index) * 40503 + longint'(offset)) % slots) * progress_walk_stride) << 12);
  endfunction

  // Leaf and table scopes of core 7's translations, for the model's coverage judgement
  function automatic void progress_build_scopes();
    scope_t scope;
    foreach (world.leaves[i])
      if (world.leaves[i].ctx == progress_hit_ctx) progress_scopes.push_back(world.leaves[i].scope);
    scope.space = SPACE_S1;
    scope.leaf = 0;
    scope.base = PROGRESS_HIT_VA;
    scope.level = 2;
    scope.asid = PROGRESS_HIT_ASID;
    scope.global_page = 0;
    scope.vmid = 0;
    progress_scopes.push_back(scope);
    // The whole walk region as one 1 GiB leaf covers each of its pages
    scope.space = SPACE_VS;
    scope.base = WALK_VA;
    scope.asid = progress_walk_ctx.asid;
    scope.vmid = progress_walk_ctx.vmid;
    for (int leaf = 0; leaf < 2; leaf++) begin
      scope.leaf = 1'(leaf);
      progress_scopes.push_back(scope);
    end
    scope.space = SPACE_G;
    scope.leaf = 0;
    scope.base = 64'(WALK_DATA_GPA);
    scope.asid = 0;
    progress_scopes.push_back(scope);
  endfunction

  // An address or ASID that holds nothing of core 7: other pages, other
  // ASIDs on core 7's own pages, or another VMID
  function automatic fence_t progress_fence(int kind);
    bit [63:0] far_page;
    bit [63:0] walk_page;
    bit [ASID_W-1:0] other_asid;
    far_page = PROGRESS_FENCE_VA + (64'($urandom_range(PROGRESS_FENCE_PAGES - 1) * progress_stride) << 12);
    walk_page = progress_walk_page($urandom_range(WALK_PAGES - 1), 0);
    case (kind)
      0: return make_fence(FENCE_SFENCE_VMA, 1, far_page, 1'($urandom), 16'h0172 + 16'($urandom_range(7)), 0, 0);
      1: return make_fence(FENCE_SFENCE_VMA, 1, progress_hit_page($urandom_range(PROGRESS_HIT_PAGES - 1)), 1,
                           16'h0172 + 16'($urandom_range(7)), 0, 0);
      2: return make_fence(FENCE_HFENCE_VVMA, 1, $urandom_range(1) ? far_page : walk_page, 1,
                           16'h00A2 + 16'($urandom_range(7)), 1, progress_walk_ctx.vmid);
      3: begin
        other_asid = $urandom_range(1) ? 16'h0172 + 16'($urandom_range(7)) : 16'h00A2 + 16'($urandom_range(7));
        return $urandom_range(1) ? make_fence(FENCE_SFENCE_VMA, 0, 0, 1, other_asid, 0, 0)
                                 : make_fence(FENCE_HFENCE_VVMA, 0, 0, 1, other_asid, 1, progress_walk_ctx.vmid);
      end
      4: return make_fence(FENCE_HFENCE_VVMA, 1, walk_page, 1'($urandom), progress_walk_ctx.asid, 1,
                           PROGRESS_OTHER_VMID);
      default: return make_fence(FENCE_HFENCE_VVMA, 1, far_page, 0, 0, 1, progress_walk_ctx.vmid);
    endcase
  endfunction

  function automatic bit progress_covers(fence_t fence);
    foreach (progress_scopes[i]) if (fence_covers(fence, progress_scopes[i])) return 1;
    return 0;
  endfunction

  // Keeps a fence queued on every idle core below core 7
  function automatic void progress_fences(int wide_percent);
    for (int core = 0; core < NUM_CORES - 1; core++) begin
      fence_t item;
      int kind;
      int address_kinds[5];
      if (!fencers[core].idle()) continue;
      address_kinds = '{0, 1, 2, 4, 5};
      kind = $urandom_range(99) < wide_percent ? 3 : address_kinds[$urandom_range(4)];
      item = progress_fence(kind);
      if (progress_covers(item)) begin
        sb.fail($sformatf("progress stimulus: fence kind %0d addr %h ASID %h VMID %h covers a page of core %0d",
                          item.kind, item.addr, item.asid, item.vmid, NUM_CORES - 1));
        continue;
      end
      void'(fencers[core].items.try_put(item));
      progress_fences_sent++;
      progress_fence_kinds[kind]++;
    end
  endfunction

  task automatic progress_run(string name, int hit_lookups, int walk_lookups, int wide_percent, int stride,
                              int load, int min_broadcasts);
    tb_traffic hit_traffic;
    int broadcasts;
    int waited;
    int hits_sent;
    int walks_sent;
    int walk_offset;
    int walked_once;
    int walked_again;
    int never_walked;
    int offers;
    int other_walks;
    // The fence mix, the strides and the load may be changed from the command line
    void'($value$plusargs("progress_wide=%d", wide_percent));
    void'($value$plusargs("progress_stride=%d", stride));
    void'($value$plusargs("progress_load=%d", load));
    progress_stride = stride;
    progress_walk_stride = stride;
    void'($value$plusargs("progress_walk_stride=%d", progress_walk_stride));
    progress_walk_ctx = walk_world();
    traffic.sweep_enable = 0;
    walk_offset = $urandom_range(WALK_PAGES - 1);
    progress_hit_ctx = world.new_ctx(0, MODE_SV39, PROGRESS_HIT_ASID, null);
    for (int i = 0; i < PROGRESS_HIT_PAGES; i++)
      void'(world.map_leaf(progress_hit_ctx, null, progress_hit_page(i), 0,
                           make_pte(44'h00_0330_0000 + 44'(i), PTE_LEAF_ALL)));
    progress_build_scopes();
    hit_traffic = new();
    for (int i = 0; i < PROGRESS_HIT_PAGES; i++) hit_traffic.add(progress_hit_ctx, progress_hit_page(i), 0);
    hit_traffic.store_percent = 0;
    hit_traffic.amo_percent = 0;
    hit_traffic.attribute_percent = 0;
    hit_traffic.prefetch_percent = 0;
    hit_traffic.user_percent = 100;
    enforce_walks();
    walk_answer_checks = 1;
    axi.latency = 30;
    axi.jitter = 10;
    reset_block(5);
    for (int i = 0; i < PROGRESS_HIT_PAGES; i++)
      send(2 * (i % NUM_CORES), make_req(progress_hit_ctx, progress_hit_page(i), ACCESS_LOAD));
    drain(100000);

    // Loads and broadcasts together. Load 1 adds L2 hits on the other ports,
    // load 2 on their data ports and walks on their instruction ports.
    if (load != 0)
      for (int port = 0; port < PROGRESS_HIT_PORT; port += (load == 2 ? 2 : 1)) begin
        agents[port].traffic = hit_traffic;
        agents[port].budget = 1000000;
        agents[port].idle_percent = 0;
      end
    broadcasts = walk_monitor().broadcasts;
    progress_active = 1;
    hits_sent = 0;
    walks_sent = 0;
    other_walks = 0;
    waited = 0;
    while ((hits_sent < hit_lookups || walks_sent < walk_lookups || !agents[PROGRESS_HIT_PORT].idle() ||
            !agents[PROGRESS_WALK_PORT].idle() || agents[PROGRESS_HIT_PORT].busy != 0 ||
            agents[PROGRESS_WALK_PORT].busy != 0) && waited < PROGRESS_CYCLE_LIMIT) begin
      progress_fences(wide_percent);
      if (hits_sent < hit_lookups && agents[PROGRESS_HIT_PORT].items.num() == 0) begin
        send(PROGRESS_HIT_PORT, make_req(progress_hit_ctx,
                                         progress_hit_page($urandom_range(PROGRESS_HIT_PAGES - 1)) +
                                         64'($urandom_range(4095)), ACCESS_LOAD));
        hits_sent++;
      end
      if (walks_sent < walk_lookups && agents[PROGRESS_WALK_PORT].items.num() == 0) begin
        send(PROGRESS_WALK_PORT, make_req(progress_walk_ctx, progress_walk_page(walks_sent, walk_offset) +
                                          64'($urandom_range(4095)), ACCESS_FETCH));
        walks_sent++;
      end
      if (load == 2)
        for (int port = 1; port < PROGRESS_HIT_PORT; port += 2)
          if (agents[port].items.num() == 0 && agents[port].busy < L1_MSHRS) begin
            send(port, make_req(progress_walk_ctx, progress_walk_page(walk_lookups + other_walks, walk_offset) +
                                64'($urandom_range(4095)), ACCESS_FETCH));
            other_walks++;
          end
      @(negedge clk);
      waited++;
    end
    broadcasts = walk_monitor().broadcasts - broadcasts;
    for (int port = 0; port < PROGRESS_HIT_PORT; port++) agents[port].budget = 0;
    wait_fences(4000);
    drain(20000);
    progress_active = 0;

    // Forward progress
    sb.check(hits_sent == hit_lookups && walks_sent == walk_lookups,
             $sformatf("%s: after %0d cycles %0d of %0d hit lookups and %0d of %0d walk lookups sent", name,
                       waited, hits_sent, hit_lookups, walks_sent, walk_lookups));
    sb.check(progress_accepted[0] == hit_lookups && progress_accepted[1] == walk_lookups,
             $sformatf("%s: %0d of %0d hit lookups and %0d of %0d walk lookups accepted", name,
                       progress_accepted[0], hit_lookups, progress_accepted[1], walk_lookups));
    sb.check(progress_answered[0] == progress_accepted[0] && progress_answered[1] == progress_accepted[1],
             $sformatf("%s: %0d of %0d hit lookups and %0d of %0d walk lookups answered", name,
                       progress_answered[0], progress_accepted[0], progress_answered[1], progress_accepted[1]));
    sb.check(broadcasts >= min_broadcasts,
             $sformatf("%s: %0d broadcasts under the load, at least %0d needed", name, broadcasts,
                       min_broadcasts));

    // One walk for every cold page of the walk load
    walked_once = 0;
    walked_again = 0;
    never_walked = 0;
    foreach (progress_walk_pages[key]) begin
      int count;
      count = walk_monitor().walks_of(progress_walk_pages[key].ctx, progress_walk_pages[key].vaddr);
      if (count == 1) begin
        walked_once++;
        sb.pass();
      end else begin
        if (count == 0) never_walked++;
        else walked_again++;
        sb.fail($sformatf("%s: cold page %h of core %0d started %0d walks under broadcasts that cover none of its pages",
                          name, progress_walk_pages[key].vaddr, NUM_CORES - 1, count));
      end
    end
    sb.check(progress_walk_pages.size() == walk_lookups,
             $sformatf("%s: %0d distinct cold pages for %0d walk lookups", name, progress_walk_pages.size(),
                       walk_lookups));

`ifndef GATE_NETLIST
    // The walk-answer properties must have seen enough answers to mean something
    offers = u_props.offers_taken;
    sb.check(offers >= walk_lookups && u_props.offers_timed >= walk_lookups / 2,
             $sformatf("%s: %0d walk answers placed, %0d with the home bank open every other cycle, at least %0d and %0d needed",
                       name, offers, u_props.offers_timed, walk_lookups, walk_lookups / 2));
    $display("%s: %0d walk answers placed, %0d after letting a usable slot pass, %0d timed, longest offer %0d cycles, %0d rule failures",
             name, offers, u_props.offers_after_passed_slot, u_props.offers_timed, u_props.offer_cycles_max,
             u_props.answer_rule_failures);
`else
    sb.fail($sformatf("%s: the walk-answer checks need the unit nets, which a netlist does not have", name));
`endif
    $display("%s: %0d cycles, %0d broadcasts, %0d fences sent by kind %p, %0d walks of other cores", name,
             waited, broadcasts, progress_fences_sent, progress_fence_kinds, other_walks);
    $display("%s: %0d cold pages walked once, %0d more than once, %0d never; %0d hit and %0d walk lookups answered",
             name, walked_once, walked_again, never_walked, progress_answered[0], progress_answered[1]);
    check_walks(name, 0);
  endtask

  task automatic test_progress_storm();
    progress_run("progress_storm", 3000, 300, 25, 1, 0, 100);
  endtask

  // Single-address fences only, so broadcasts come as fast as the engine sends them
  task automatic test_progress_storm_dense();
    progress_run("progress_storm_dense", 3000, 300, 0, 1, 0, 1000);
  endtask

  // Core 7's pages and every fenced address on one bank
  task automatic test_progress_storm_bank();
    progress_run("progress_storm_bank", 3000, 300, 10, NUM_BANKS, 0, 150);
  endtask

  // The other cores' data ports add uniform random L2 hits and their
  // instruction ports walk cold pages, so answers come several at a time
  task automatic test_progress_storm_loaded();
    progress_run("progress_storm_loaded", 3000, 300, 0, 1, 2, 1000);
  endtask

  // As loaded, with half the fences ASID-wide, so the banks sweep their sets
  // and requests turn urgent while answers are on offer
  task automatic test_progress_storm_sweeps();
    progress_run("progress_storm_sweeps", 3000, 300, 50, 1, 2, 60);
  endtask
