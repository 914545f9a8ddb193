  // CORNER-CASE WORLD
  localparam bit [63:0] GLOBAL_BASE = 64'h0000_0000_6000_0000;
  localparam int GLOBAL_PAGES = 6;
  localparam bit [55:0] GLOBAL_GPA = 56'h0000_0120_0000_0000;
  localparam bit [55:0] MISALIGNED_FINAL_GPA = 56'h0000_0100_0000_0000;
  localparam bit [55:0] MISALIGNED_TABLE_GPA = 56'h0000_0140_0000_0000;
  localparam bit [55:0] SPLIT_GPA = 56'h0000_0180_0000_0000;

  ctx_t      global_ctx[2][2];             // V, then the ASID fenced and the other one
  leaf_rec_t global_leaf[2][2][GLOBAL_PAGES];
  leaf_rec_t local_leaf[2][GLOBAL_PAGES];
  int        races_seen;       // races whose walk read the leaf
  int        races_old;        // races answered after the write with the old leaf
  int        races_drawn;
  int        bursts_together;  // bursts with two or more lookups accepted in one cycle
  int        bursts_two_cores; // of them, bursts of two or more cores, whose walk is followed

  function automatic leaf_rec_t last_leaf();
    return world.leaves[world.leaves.size() - 1];
  endfunction

  // Global pages mapped alike in two ASIDs, beside non-global pages of the first
  function automatic void build_global_pages();
    for (int guest = 0; guest < 2; guest++) begin
      tb_vm vm;
      vm = guest ? scenario_vms[MODE_SV48] : null;
      for (int space = 0; space < 2; space++) begin
        global_ctx[guest][space] = world.new_ctx(1'(guest), MODE_SV39, 16'h0150 + 16'(2 * guest + space), vm);
        scenario_asids.push_back(global_ctx[guest][space].asid);
      end
      if (guest)
        void'(world.map_g(vm, GLOBAL_GPA, 1, make_pte(world.random_frame(1, 0), PTE_LEAF_ALL)));
      for (int i = 0; i < GLOBAL_PAGES; i++) begin
        bit [43:0] frame;
        bit [43:0] local_frame;
        frame = guest ? 44'((GLOBAL_GPA >> 12) + 56'(i)) : world.random_frame(0, 0);
        local_frame = guest ? 44'((GLOBAL_GPA >> 12) + 56'(GLOBAL_PAGES + i)) : world.random_frame(0, 0);
        for (int space = 0; space < 2; space++) begin
          void'(world.map_leaf(global_ctx[guest][space], vm, GLOBAL_BASE + 64'(i) * 4096, 0,
                               make_pte(frame, PTE_LEAF_ALL | PTE_G)));
          global_leaf[guest][space][i] = last_leaf();
          traffic.add(global_ctx[guest][space], GLOBAL_BASE + 64'(i) * 4096, 0);
        end
        void'(world.map_leaf(global_ctx[guest][0], vm, GLOBAL_BASE + 64'(GLOBAL_PAGES + i) * 4096, 0,
                             make_pte(local_frame, PTE_LEAF_ALL)));
        local_leaf[guest][i] = last_leaf();
        traffic.add(global_ctx[guest][0], GLOBAL_BASE + 64'(GLOBAL_PAGES + i) * 4096, 0);
      end
    end
  endfunction

  // One misaligned superpage for every stage and size
  function automatic void build_misaligned_pages();
    tb_misaligned_item item;
    tb_vm vm;
    ctx_t host;
    ctx_t guest;
    int index;
    item = new();
    vm = scenario_vms[MODE_SV39];
    host = world.new_ctx(0, MODE_SV48, 16'h0158, null);
    guest = world.new_ctx(1, MODE_SV39, 16'h0159, vm);
    scenario_asids.push_back(host.asid);
    scenario_asids.push_back(guest.asid);
    index = 0;
    for (int stage = 0; stage < 4; stage++) begin
      for (int level = 1; level <= 2; level++) begin
        bit [63:0] vaddr;
        bit [43:0] stray;
        if (!item.randomize() with { stage == local::stage; level == local::level; }) begin
          sb.fail("misaligned superpage: randomize failed");
          continue;
        end
        stray = 44'd1 << item.ppn_bit;
        vaddr = 64'(1 + 16 * index + (item.region % 16)) << 30;
        index++;
        case (item.stage)
          MISALIGNED_FIRST_V0: begin
            vaddr = vaddr & ~(world.level_size(level) - 1);
            if (world.map_leaf(host, null, vaddr, level,
                               make_pte(world.random_frame(level, 0) | stray, PTE_LEAF_ALL)) != 0)
              traffic.add(host, vaddr, level);
          end
          MISALIGNED_FIRST_VS: begin
            bit [43:0] ppn;
            ppn = 44'(GUEST_DATA_GPA >> 12) | stray;
            if (world.map_leaf(guest, vm, vaddr, level, make_pte(ppn, PTE_LEAF_ALL)) != 0)
              traffic.add(guest, vaddr, level);
          end
          MISALIGNED_GUEST_FINAL: begin
            bit [55:0] gpa;
            gpa = MISALIGNED_FINAL_GPA + (56'(index) << 30) + (56'(item.table_index) << 12);
            if (world.map_leaf(guest, vm, vaddr, 0, make_pte(44'(gpa >> 12), PTE_LEAF_ALL)) != 0 &&
                world.map_g(vm, gpa & ~56'(world.level_size(level) - 1), level,
                            make_pte(world.random_frame(level, 0) | stray, PTE_LEAF_ALL)) != 0)
              traffic.add(guest, vaddr, 0);
          end
          default: begin
            // The root entry points at a level-1 table whose G-stage page is misaligned
            bit [55:0] table_gpa;
            bit [55:0] root_entry;
            table_gpa = MISALIGNED_TABLE_GPA + (56'(index) << 30);
            root_entry = (56'(guest.s1_root) << 12) + vm.guest_tables.write_offset + 56'(vaddr[38:30]) * 8;
            mem.poke(root_entry, make_pte(44'(table_gpa >> 12), PTE_V));
            void'(world.map_g(vm, table_gpa & ~56'(world.level_size(level) - 1), level,
                              make_pte(world.random_frame(level, 0) | stray, PTE_LEAF_ALL)));
            traffic.add(guest, vaddr | (64'(item.table_index) << 21), 0);
          end
        endcase
      end
    end
  endfunction

  // Guest superpages over host pages of every smaller size
  function automatic void build_split_pages();
    tb_split_item item;
    tb_vm vm;
    item = new();
    vm = scenario_vms[MODE_SV48];
    for (int kind = 0; kind < 3; kind++) begin
      ctx_t guest;
      bit [63:0] vaddr;
      bit [55:0] gpa;
      bit [63:0] host_bytes;
      int pieces_in_guest;
      int targets;
      if (!item.randomize() with { guest_level == (kind == 0 ? 1 : 2); host_level == (kind == 2 ? 1 : 0); }) begin
        sb.fail("split superpage: randomize failed");
        continue;
      end
      guest = world.new_ctx(1, MODE_SV48, 16'h015A + 16'(kind), vm);
      scenario_asids.push_back(guest.asid);
      vaddr = 64'(item.region + 8 * kind) << 30;
      gpa = SPLIT_GPA + (56'(kind) << 30);
      void'(world.map_leaf(guest, vm, vaddr, int'(item.guest_level), make_pte(44'(gpa >> 12), PTE_LEAF_ALL)));
      host_bytes = world.level_size(int'(item.host_level));
      pieces_in_guest = 1 << (LEVEL_VPN_W * (item.guest_level - item.host_level));
      targets = 0;
      for (int j = 0; j < int'(item.pieces); j++) begin
        int piece;
        bit [63:0] flags;
        piece = int'((longint'(j) * longint'(item.frame_stride)) % pieces_in_guest);
        if ($urandom_range(99) < item.missing_percent) continue;
        flags = $urandom_range(99) < item.readonly_percent ? PTE_LEAF_ALL & ~PTE_W : PTE_LEAF_ALL;
        void'(world.map_g(vm, gpa + 56'(piece) * 56'(host_bytes), int'(item.host_level),
                          make_pte(world.random_frame(int'(item.host_level), 0), flags)));
        if (targets < 24) begin
          traffic.add(guest, vaddr + 64'(piece) * host_bytes, int'(item.host_level));
          targets++;
        end
      end
      $display("scenario split page %0d: guest level %0d over host level %0d, %0d pieces", kind,
               item.guest_level, item.host_level, item.pieces);
    end
  endfunction

  function automatic void build_corner_world();
    build_global_pages();
    build_misaligned_pages();
    build_split_pages();
  endfunction

  // CORNER-CASE STEPS
  // Until the queued lookups are accepted and the watched ones answered
  task automatic wait_watched(int limit);
    int waited;
    bit busy;
    waited = 0;
    busy = 1;
    while (busy && waited < limit) begin
      busy = sb.watched_outstanding() != 0;
      foreach (agents[p]) if (agents[p].items.num() != 0) busy = 1;
      if (busy) begin
        @(negedge clk);
        waited++;
      end
    end
  endtask

  // A leaf is written and fenced a few cycles after a walk read it
  task automatic race_step(tb_race_item race, tb_pte_mutation mutation);
    leaf_rec_t leaf;
    bit found;
    bit [63:0] page;
    bit read_seen;
    bit last_read;
    int waited;
    found = 0;
    mutation.leaf_count = world.leaves.size();
    for (int attempt = 0; attempt < 16 && !found; attempt++) begin
      if (!mutation.randomize()) begin
        sb.fail("race: randomize failed");
        return;
      end
      leaf = world.leaves[mutation.leaf_pick];
      found = leaf.scope.space != SPACE_G && leaf.scope.leaf;
    end
    if (!found) return;
    race.pages = leaf.scope.level == 0 ? 1 : 8;
    race.delay_class = races_drawn % 3;
    races_drawn++;
    if (!race.randomize()) begin
      sb.fail("race: randomize failed");
      return;
    end
    page = leaf.scope.base + 64'(race.page) * 4096;
    last_read = !(leaf.ctx.v && leaf.ctx.g_mode != MODE_BARE);

    // Nothing cached for the page, so the lookups walk
    void'(fencers[race.core].items.try_put(covering_fence(leaf, 1)));
    wait_fences(3000);
    axi.delivered.delete(leaf.addr[55:3]);
    sb.watch(cycle);
    sb.watched[page_key(leaf.ctx, page)] = 1;
    @(negedge clk);
    for (int i = 0; i < int'(race.ports); i++) begin
      int port;
      port = (int'(race.first_port) + 5 * i) % NUM_PORTS;
      send(port, make_req(leaf.ctx, page + 64'($urandom_range(4095)),
                          port % 2 ? ACCESS_FETCH : ACCESS_LOAD, 1'(leaf.pte[4] == 0)));
    end
    waited = 0;
    while (!axi.delivered.exists(leaf.addr[55:3]) && waited < 3000) begin
      @(negedge clk);
      waited++;
    end
    read_seen = axi.delivered.exists(leaf.addr[55:3]);

    wait_cycles(int'(race.delay));
    sb.watch_write_cycle = cycle;
    mem.write(leaf.addr, mutation.apply(mem.read(leaf.addr)), leaf.scope);
    void'(fencers[race.core].items.try_put(covering_fence(leaf, race.by_address)));
    wait_fences(3000);
    wait_watched(5000);
    // Answers before the write saw the old leaf alone, so they count apart
    if (read_seen && sb.watch_fast + sb.watch_slow != 0)
      coverage_race(int'(race.delay), last_read,
                    sb.watch_old != 0 ? 2 : sb.watch_new != 0 ? 1 : 0);
    if (sb.watch_old != 0) races_old++;
    sb.watched.delete();

    // Every port after the fence
    touch(leaf.ctx, page);
  endtask

  function automatic void coverage_race(int delay, bit last_read, int outcome);
    sb.coverage.sample_race(delay, last_read, outcome);
    races_seen++;
  endfunction

  // Global pages of one ASID under a fence of that ASID, then of every ASID
  task automatic global_step(tb_global_item item);
    int guest;
    ctx_t fenced;
    ctx_t other;
    fence_t fence;
    guest = int'(item.guest);
    fenced = global_ctx[guest][0];
    other = global_ctx[guest][1];

    // Every port caches the pages
    for (int i = 0; i < GLOBAL_PAGES; i++) begin
      touch(fenced, GLOBAL_BASE + 64'(i) * 4096);
      touch(other, GLOBAL_BASE + 64'(i) * 4096);
      touch(fenced, GLOBAL_BASE + 64'(GLOBAL_PAGES + i) * 4096);
    end
    wait_watched(5000);
    wait_cycles(20);

    // Both ASIDs must map a global page alike, so both words change together
    if (item.change_global) begin
      bit [63:0] value;
      value = global_leaf[guest][0][item.page].pte ^ (64'd1 << 40);
      for (int space = 0; space < 2; space++) begin
        mem.write(global_leaf[guest][space][item.page].addr, value, global_leaf[guest][space][item.page].scope);
        global_leaf[guest][space][item.page].pte = value;
      end
    end
    if (item.change_local) begin
      bit [63:0] value;
      value = local_leaf[guest][item.page].pte ^ (64'd1 << 40);
      mem.write(local_leaf[guest][item.page].addr, value, local_leaf[guest][item.page].scope);
      local_leaf[guest][item.page].pte = value;
    end
    fence = make_fence(guest ? FENCE_HFENCE_VVMA : FENCE_SFENCE_VMA, item.by_address,
                       GLOBAL_BASE + 64'(GLOBAL_PAGES + item.page) * 4096, 1, fenced.asid, 1'(guest),
                       fenced.vmid);
    void'(fencers[item.core].items.try_put(fence));
    wait_fences(3000);

    // The unchanged global pages again, on the ports that cached them
    sb.watch(cycle);
    for (int i = 0; i < GLOBAL_PAGES; i++)
      if (!(item.change_global && i == int'(item.page))) sb.watched[page_key(fenced, GLOBAL_BASE + 64'(i) * 4096)] = 1;
    for (int i = 0; i < GLOBAL_PAGES; i++) begin
      touch(fenced, GLOBAL_BASE + 64'(i) * 4096);
      touch(other, GLOBAL_BASE + 64'(i) * 4096);
      touch(fenced, GLOBAL_BASE + 64'(GLOBAL_PAGES + i) * 4096);
    end
    wait_watched(5000);
    $display("global step: V=%0d, fence by address %0d, global page %0s, local page %0s: %0d global lookups from the L1, %0d later",
             guest, item.by_address, item.change_global ? "changed" : "kept",
             item.change_local ? "changed" : "kept", sb.watch_fast, sb.watch_slow);
    if (sb.watch_fast != 0) sb.coverage.sample_global(item.guest);
    sb.watched.delete();

    // A fence of every ASID retires the global write
    if (item.change_global) begin
      void'(fencers[item.core].items.try_put(covering_fence(global_leaf[guest][0][item.page], 0)));
      wait_fences(3000);
      touch(fenced, GLOBAL_BASE + 64'(item.page) * 4096);
      touch(other, GLOBAL_BASE + 64'(item.page) * 4096);
    end
  endtask

  // One cold page from several cores, presented in one cycle
  task automatic synced_burst(tb_burst_item burst, tb_lookup_item item);
    target_t target;
    int ports[$];
    int waited;
    bit ready;
    longint unsigned first;
    int together;
    bit two_cores;
    if (!burst.randomize()) begin
      sb.fail("burst: randomize failed");
      return;
    end
    target = traffic.targets[$urandom_range(traffic.targets.size() - 1)];
    for (int attempt = 0; attempt < 16 && sb.translated.exists(page_key(target.ctx, target.vaddr)); attempt++)
      target = traffic.targets[$urandom_range(traffic.targets.size() - 1)];
    for (int i = 0; i < int'(burst.ports); i++) ports.push_back((int'(burst.first_port) + int'(burst.stride) * i) % NUM_PORTS);

    // Quiet the ports, then hand every one its lookup at the same edge
    foreach (ports[i]) agents[ports[i]].hold = 1;
    waited = 0;
    ready = 0;
    while (!ready && waited < 500) begin
      ready = 1;
      foreach (ports[i])
        if (agents[ports[i]].presenting || agents[ports[i]].busy >= agents[ports[i]].max_outstanding) ready = 0;
      if (!ready) begin
        @(negedge clk);
        waited++;
      end
    end
    foreach (ports[i]) begin
      item.instruction_port = ports[i] % 2;
      item.guest = target.ctx.v;
      if (!item.randomize()) begin
        sb.fail("burst lookup: randomize failed");
        break;
      end
      agents[ports[i]].burst_accept_cycle = 0;
      agents[ports[i]].burst_items.push_back(item.request(target.ctx, target.vaddr));
    end
    foreach (ports[i]) agents[ports[i]].hold = 0;
    begin
      int unsigned cores;
      cores = 0;
      foreach (ports[i]) cores |= 1 << (ports[i] / 2);
      walk_monitor().watch(target.ctx, target.vaddr, cores, cycle);
    end

    waited = 0;
    ready = 0;
    while (!ready && waited < 2000) begin
      @(negedge clk);
      waited++;
      ready = 1;
      foreach (ports[i])
        if (agents[ports[i]].burst_items.size() != 0 || agents[ports[i]].current_burst) ready = 0;
    end
    first = NEVER;
    foreach (ports[i])
      if (agents[ports[i]].burst_accept_cycle != 0 && agents[ports[i]].burst_accept_cycle < first)
        first = agents[ports[i]].burst_accept_cycle;
    together = 0;
    two_cores = 0;
    foreach (ports[i])
      if (agents[ports[i]].burst_accept_cycle == first) begin
        together++;
        if (ports[i] / 2 != ports[0] / 2) two_cores = 1;
      end
    if (together >= 2) begin
      sb.coverage.sample_burst(together, two_cores);
      bursts_together++;
    end
    // Only a burst of two cores in one cycle has its walk followed
    if (together >= 2 && two_cores) bursts_two_cores++;
    else walk_monitor().unwatch(target.ctx, target.vaddr);
  endtask

  task automatic corner_steps(tb_corner_phase corner, tb_race_item race, tb_pte_mutation mutation,
                              tb_global_item global_item, tb_burst_item burst, tb_lookup_item item);
    if (!corner.randomize()) begin
      sb.fail("corner phase: randomize failed");
      return;
    end
    for (int i = 0; i < int'(corner.bursts); i++) begin
      synced_burst(burst, item);
      wait_cycles(20);
    end
    for (int i = 0; i < int'(corner.races); i++) race_step(race, mutation);
    for (int i = 0; i < int'(corner.global_rounds); i++) begin
      global_item.pages = GLOBAL_PAGES;
      if (!global_item.randomize()) begin
        sb.fail("global step: randomize failed");
        continue;
      end
      global_step(global_item);
    end
  endtask
