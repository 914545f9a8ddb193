  // FAULT REGIONS
  // A fault goes stale only with a fence that covers the PTE where its walk
  // stopped. An address fence covers a leaf or invalid level-L PTE when its
  // address falls in the 2^(12+9L) bytes that PTE maps, so software may turn
  // an invalid level-1 PTE into a 2 MiB leaf and fence any page of it.
  localparam int FAULT_PORT = 2 * (NUM_CORES - 1);  // core 7's data port
  localparam int FAULT_CORES = NUM_CORES - 1;        // cores that fence
  localparam int FAULT_REGION_OFFSETS = 12;          // write and fence, cycles after the stopping read
  localparam int FAULT_OTHER_PORTS[3] = '{0, 5, 9};
  localparam bit [63:0] FAULT_REGION_VA = 64'h0000_0000_4000_0000;
  localparam bit [55:0] FAULT_REGION_GPA = 56'h0000_0060_0000_0000;

  typedef struct {
    ctx_t      ctx;
    bit [63:0] page;     // the faulting lookup
    bit [55:0] slot;     // host address of the PTE where its walk stops
    bit [63:0] new_pte;  // the 2 MiB leaf written there
    fence_t    inner;    // another page of that PTE's region
    fence_t    outer;    // a page of the next region
  } fault_case_t;

  // At least a third of the rounds must complete the fence while the first
  // lookup is still unanswered, or the test raced too little
  int fault_region_raced;

  // The memory takes the scope of a write to a table that a builder made from
  // that table, so the caller's is left empty
  function automatic scope_t table_owned();
    scope_t scope;
    scope.space = SPACE_S1;
    scope.leaf = 0;
    scope.base = 0;
    scope.level = 0;
    scope.asid = 0;
    scope.global_page = 0;
    scope.vmid = 0;
    return scope;
  endfunction

  // The PTE that ends the model's walk, and the reads the walk takes when
  // nothing is cached
  function automatic bit [52:0] stop_word(lookup_req_t request, output int reads);
    sb.model.read_log.delete();
    void'(sb.model.translate(request));
    reads = sb.model.read_log.size();
    return sb.model.read_log[reads - 1];
  endfunction

  function automatic longint unsigned delivered(bit [52:0] word);
    return axi.delivered.exists(word) ? axi.delivered[word] : 0;
  endfunction

  task automatic wait_fence_done(int core, int completed, int limit);
    int waited;
    waited = 0;
    while (fencers[core].completed == completed && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (fencers[core].completed == completed)
      sb.fail($sformatf("core %0d fence not done within %0d cycles", core, limit));
  endtask

  // The answers the model allows for a lookup accepted in the given cycle
  function automatic void model_allows(lookup_req_t request, longint unsigned accept, output int count,
                                       output int faults);
    model_rsp_t answers[$];
    sb.model.legal_answers(request, accept, accept, answers);
    count = answers.size();
    faults = 0;
    foreach (answers[i]) if (answers[i].rsp.fault != FAULT_NONE) faults++;
  endfunction

  function automatic void lookup_everywhere(lookup_req_t request);
    send(FAULT_PORT, request);
    foreach (FAULT_OTHER_PORTS[i]) send(FAULT_OTHER_PORTS[i], request);
  endfunction

  // The model alone: a fence just outside the region leaves the fault legal,
  // one inside it leaves only the new leaf
  task automatic fault_region_model_round(string name, fault_case_t item);
    lookup_req_t request;
    int count;
    int faults;
    request = make_req(item.ctx, item.page, ACCESS_LOAD);
    send(FAULT_PORT, request);
    drain(5000);
    mem.write(item.slot, item.new_pte, table_owned());
    void'(fencers[0].items.try_put(item.outer));
    wait_fence_done(0, fencers[0].completed, 1000);
    model_allows(request, cycle + 1, count, faults);
    sb.check(count == 2 && faults == 1,
             $sformatf("%s: after a fence outside the region the model allows %0d answers, %0d faults, expected the fault and the leaf",
                       name, count, faults));
    lookup_everywhere(request);
    drain(5000);
    void'(fencers[1].items.try_put(item.inner));
    wait_fence_done(1, fencers[1].completed, 1000);
    model_allows(request, cycle + 1, count, faults);
    sb.check(count == 1 && faults == 0,
             $sformatf("%s: after a fence inside the region the model allows %0d answers, %0d faults, expected the leaf alone",
                       name, count, faults));
    lookup_everywhere(request);
    drain(5000);
  endtask

  // The PTE is rewritten while the fault is in flight, and another page of
  // its region is fenced. Lookups accepted after the fence completes must
  // see the leaf, also where they join the fault's MSHR or tracker entry.
  task automatic fault_region_round(string name, fault_case_t item, int offset, int core);
    lookup_req_t request;
    bit [52:0] word;
    int reads;
    int count;
    int faults;
    int completed;
    longint unsigned seen;
    longint unsigned beat;
    int waited;
    request = make_req(item.ctx, item.page, ACCESS_LOAD);
    word = stop_word(request, reads);
    seen = delivered(word);
    send(FAULT_PORT, request);
    waited = 0;
    while (delivered(word) <= seen && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    beat = delivered(word);
    if (beat <= seen) begin
      sb.fail($sformatf("%s: the stopping PTE %h was never read", name, {word, 3'b000}));
      drain(5000);
      return;
    end
    while (cycle < beat + longint'(offset)) @(negedge clk);
    mem.write(item.slot, item.new_pte, table_owned());
    completed = fencers[core].completed;
    void'(fencers[core].items.try_put(item.inner));
    foreach (FAULT_OTHER_PORTS[i]) send(FAULT_OTHER_PORTS[i], request);
    wait_fence_done(core, completed, 1000);
    if (agents[FAULT_PORT].busy != 0) fault_region_raced++;
    lookup_everywhere(request);
    model_allows(request, cycle + 1, count, faults);
    sb.check(count == 1 && faults == 0,
             $sformatf("%s offset %0d: after the fence the model allows %0d answers, %0d faults, expected the leaf alone",
                       name, offset, count, faults));
    drain(5000);
  endtask

  task automatic fault_region_sweep(string name, fault_case_t items[$]);
    fault_region_model_round({name, " model"}, items[0]);
    fault_region_raced = 0;
    for (int offset = 0; offset < FAULT_REGION_OFFSETS; offset++)
      fault_region_round(name, items[offset + 1], offset, offset % FAULT_CORES);
    $display("%s: %0d of %0d rounds completed the fence with the fault in flight", name, fault_region_raced,
             FAULT_REGION_OFFSETS);
    sb.check(fault_region_raced * 3 >= FAULT_REGION_OFFSETS,
             $sformatf("%s: only %0d of %0d rounds completed the fence with the fault in flight", name,
                       fault_region_raced, FAULT_REGION_OFFSETS));
  endtask

  task automatic test_fault_region();
    fault_case_t items[$];
    fault_case_t item;
    ctx_t ctx;
    tb_vm vm;
    bit [63:0] region;
    bit [63:0] page;
    int other;

    // V=0: level-1 PTEs of one table, 2 MiB regions after the first
    ctx = world.new_ctx(0, MODE_SV39, 16'h00E1, null);
    void'(world.map_leaf(ctx, null, FAULT_REGION_VA, 0, make_pte(44'h00_0600_0000, PTE_LEAF_ALL)));
    for (int round = 0; round <= FAULT_REGION_OFFSETS; round++) begin
      region = FAULT_REGION_VA + 64'(round + 1) * 64'h20_0000;
      other = $urandom_range(510);
      item.ctx = ctx;
      item.page = region + 64'($urandom_range(511)) * 4096;
      if (64'(other) * 4096 == item.page - region) other++;
      item.slot = world.s1_tables.slot(56'(ctx.s1_root) << 12, MODE_SV39, region, 1);
      item.new_pte = make_pte(44'h00_0610_0000 + 44'(round) * 512, PTE_LEAF_ALL);
      item.inner = make_fence(FENCE_SFENCE_VMA, 1, region + 64'(other) * 4096, 1'($urandom), ctx.asid, 0, 0);
      item.outer = make_fence(FENCE_SFENCE_VMA, 1, region + 64'h20_0000 + 64'(other) * 4096, 1, ctx.asid, 0, 0);
      items.push_back(item);
    end

    // V=1: level-1 PTEs of the VS stage, with the G stage mapping every leaf
    vm = world.new_vm(MODE_SV39, 14'h0E2);
    ctx = world.new_ctx(1, MODE_SV39, 16'h00E2, vm);
    void'(world.map_g(vm, FAULT_REGION_GPA, 1, make_pte(44'h00_0620_0000, PTE_LEAF_ALL)));
    void'(world.map_leaf(ctx, vm, FAULT_REGION_VA, 0, make_pte(44'(FAULT_REGION_GPA >> 12), PTE_LEAF_ALL)));
    for (int round = 0; round <= FAULT_REGION_OFFSETS; round++) begin
      bit [55:0] gpa;
      region = FAULT_REGION_VA + 64'(round + 1) * 64'h20_0000;
      gpa = FAULT_REGION_GPA + 56'(round + 1) * 56'h20_0000;
      void'(world.map_g(vm, gpa, 1, make_pte(44'h00_0620_0000 + 44'(round + 1) * 512, PTE_LEAF_ALL)));
      other = $urandom_range(510);
      item.ctx = ctx;
      item.page = region + 64'($urandom_range(511)) * 4096;
      if (64'(other) * 4096 == item.page - region) other++;
      item.slot = vm.guest_tables.slot(56'(ctx.s1_root) << 12, MODE_SV39, region, 1);
      item.new_pte = make_pte(44'(gpa >> 12), PTE_LEAF_ALL);
      item.inner = make_fence(FENCE_HFENCE_VVMA, 1, region + 64'(other) * 4096, 1'($urandom), ctx.asid, 1,
                               vm.vmid);
      item.outer = make_fence(FENCE_HFENCE_VVMA, 1, region + 64'h20_0000 + 64'(other) * 4096, 1, ctx.asid, 1,
                                vm.vmid);
      items.push_back(item);
    end

    // Guest-page faults: a VS 4 KiB leaf into a 2 MiB guest region whose
    // G-stage level-1 PTE is invalid until it becomes a 2 MiB leaf
    vm = world.new_vm(MODE_SV39, 14'h0E3);
    ctx = world.new_ctx(1, MODE_SV39, 16'h00E3, vm);
    void'(world.map_g(vm, FAULT_REGION_GPA, 0, make_pte(44'h00_0630_0000, PTE_LEAF_ALL)));
    for (int round = 0; round <= FAULT_REGION_OFFSETS; round++) begin
      bit [55:0] gpa;
      gpa = FAULT_REGION_GPA + 56'(round + 1) * 56'h20_0000;
      page = FAULT_REGION_VA + 64'(round) * 4096;
      other = $urandom_range(510);
      void'(world.map_leaf(ctx, vm, page, 0, make_pte(44'(gpa >> 12) + 44'(other + 1), PTE_LEAF_ALL)));
      item.ctx = ctx;
      item.page = page;
      item.slot = world.g_tables.slot(vm.g_root, MODE_SV39, 64'(gpa), 1);
      item.new_pte = make_pte(44'h00_0630_0000 + 44'(round + 1) * 512, PTE_LEAF_ALL);
      item.inner = make_fence(FENCE_HFENCE_GVMA, 1, 64'(gpa) + 64'(other) * 4096, 0, 0, 1, vm.vmid);
      item.outer = make_fence(FENCE_HFENCE_GVMA, 1, 64'(gpa) + 64'h20_0000 + 64'(other) * 4096, 0, 0, 1,
                                vm.vmid);
      items.push_back(item);
    end

    axi.latency = 20;
    axi.jitter = 0;
    reset_block(5);
    fault_region_sweep("fault_region v0", items[0:FAULT_REGION_OFFSETS]);
    fault_region_sweep("fault_region vs", items[FAULT_REGION_OFFSETS + 1:2 * FAULT_REGION_OFFSETS + 1]);
    fault_region_sweep("fault_region guest", items[2 * FAULT_REGION_OFFSETS + 2:3 * FAULT_REGION_OFFSETS + 2]);
    wait_fences(2000);
  endtask

  // FAULT PROGRESS
  // Core 7's lookup faults while cores 0 to 6 fence other pages of its
  // address space, outside the region of the PTE where its walk stops, each
  // time that PTE's read returns plus an offset. No fence covers the fault,
  // so it must be answered within the walk time plus the time of the seven
  // fences queued ahead. The bound allows per read the memory latency and
  // FAULT_WALK_STEP cycles for the walker's step and the read handshakes,
  // twice the L2 hit time for the way from the L1 to the walker and back,
  // and 40 cycles per fence, the single-address sync target.
  localparam int FAULT_PROGRESS_OFFSETS = 9;   // 0 to 8 cycles after the stopping read
  localparam int FAULT_PROGRESS_LATENCY = 30;
  localparam int FAULT_WALK_STEP = 8;
  localparam bit [63:0] FAULT_PROGRESS_VA = 64'h0000_2000_0000_0000;  // level-3 index 64
  localparam bit [55:0] FAULT_PROGRESS_GPA = 56'h0000_0080_0000_0000;

  typedef struct {
    string     name;
    ctx_t      ctx;
    bit [63:0] page;    // a page of the region, drawn anew for each trial
    int        level;   // first-stage level of the region the fences stay out of
    int        span;    // pages of the region that a trial may look up
    fence_t    fence;   // kind, ASID and VMID of the stream
    bit        in_region;  // fence other pages inside the region, not beside it
    bit        fresh;      // look up the page numbered by the offset, so a translation is walked each time
  } progress_case_t;

  int fault_progress_failures;
  int fault_progress_worst;

  function automatic int fault_progress_bound(int reads);
    return reads * (FAULT_PROGRESS_LATENCY + FAULT_WALK_STEP) + 2 * L2_HIT_CYCLES +
           FAULT_CORES * SYNC_ADDRESS_CYCLES;
  endfunction

  // A page of the same address space in a neighbouring region of the level
  function automatic bit [63:0] outside_page(progress_case_t item, mode_e mode);
    bit [63:0] size;
    bit [63:0] base;
    bit [63:0] address;
    int step;
    size = level_bytes(item.level);
    base = item.page & ~(size - 1);
    step = $urandom_range(1, 4);
    if ($urandom_range(1)) step = -step;
    address = base + 64'(longint'(step)) * size;
    address += (64'($urandom) << 12) & (size - 1) & 64'h3FFF_F000;
    return tb_world::canonical(mode, address);
  endfunction

  // Another page inside the region of the level, never the looked-up one.
  // With a Bare VS stage the address is guest physical and is left as drawn.
  function automatic bit [63:0] inside_page(progress_case_t item, mode_e mode, bit [63:0] vaddr);
    bit [63:0] size;
    bit [63:0] base;
    bit [63:0] address;
    size = level_bytes(item.level);
    base = item.page & ~(size - 1);
    do address = base + ((64'($urandom) << 12) & (size - 1));
    while ((address >> 12) == (vaddr >> 12));
    return mode == MODE_BARE ? address : tb_world::canonical(mode, address);
  endfunction

  function automatic bit [63:0] stream_address(progress_case_t item, mode_e mode, bit [63:0] vaddr);
    if (!item.fence.has_addr) return 0;
    return item.in_region ? inside_page(item, mode, vaddr) : outside_page(item, mode);
  endfunction

  task automatic fault_progress_trial(progress_case_t item, int offset);
    lookup_req_t request;
    bit [52:0] word;
    int reads;
    int bound;
    int waited;
    int bursts;
    int walks;
    int index;
    bit pending;
    longint unsigned seen;
    longint unsigned trigger;
    mode_e mode;
    index = item.fresh ? offset : $urandom_range(item.span - 1);
    request = make_req(item.ctx, item.page + 64'(index) * 4096 + 64'($urandom_range(4095)), ACCESS_LOAD);
    mode = item.ctx.s1_mode;
    word = stop_word(request, reads);
    bound = fault_progress_bound(reads);
    walks = walk_monitor().walks_of(request.ctx, request.vaddr);
    seen = delivered(word);
    send(FAULT_PORT, request);
    waited = 0;
    bursts = 0;
    pending = 0;
    while ((!agents[FAULT_PORT].idle() || agents[FAULT_PORT].busy != 0) && waited < bound) begin
      if (delivered(word) > seen) begin
        seen = delivered(word);
        trigger = seen + longint'(offset);
        pending = 1;
      end
      if (pending && cycle >= trigger) begin
        for (int core = 0; core < FAULT_CORES; core++)
          if (fencers[core].idle()) begin
            fence_t fence;
            fence = item.fence;
            fence.addr = stream_address(item, mode, request.vaddr);
            void'(fencers[core].items.try_put(fence));
          end
        pending = 0;
        bursts++;
      end
      @(negedge clk);
      waited++;
    end
    if (!agents[FAULT_PORT].idle() || agents[FAULT_PORT].busy != 0) begin
      fault_progress_failures++;
      sb.fail($sformatf("%s offset %0d: cycle watchdog, lookup of %h (walk of %0d reads stops at %h) not answered within %0d cycles, %0d fence bursts",
                        item.name, offset, request.vaddr, reads, {word, 3'b000}, bound, bursts));
      wait_fences(4000);
      drain(5000);
      return;
    end
    walks = walk_monitor().walks_of(request.ctx, request.vaddr) - walks;
    sb.check(walks == 1,
             $sformatf("%s offset %0d: lookup of %h walked %0d times under fences outside its region",
                       item.name, offset, request.vaddr, walks));
    if (int'(last_latency[FAULT_PORT]) > fault_progress_worst) fault_progress_worst = int'(last_latency[FAULT_PORT]);
    $display("%s offset %0d: answered %0d cycles after acceptance (bound %0d), %0d walks, %0d fence bursts",
             item.name, offset, last_latency[FAULT_PORT], bound, walks, bursts);
    wait_fences(4000);
    drain(5000);
  endtask

  task automatic fault_progress_run(string name, progress_case_t items[$]);
    axi.latency = FAULT_PROGRESS_LATENCY;
    axi.jitter = 0;
    reset_block(5);
    fault_progress_failures = 0;
    fault_progress_worst = 0;
    for (int offset = 0; offset < FAULT_PROGRESS_OFFSETS; offset++)
      foreach (items[i]) fault_progress_trial(items[i], offset);
    $display("%s: %0d of %0d trials not answered within the bound, longest answer %0d cycles", name,
             fault_progress_failures, FAULT_PROGRESS_OFFSETS * items.size(), fault_progress_worst);
  endtask

  // A first-stage region at each level whose PTE is invalid, the tables above it made
  function automatic void level_cases(string name, ctx_t ctx, tb_pt_builder tables, fence_t fence,
                                      ref progress_case_t items[$]);
    progress_case_t item;
    bit [63:0] pages[4];
    pages = '{FAULT_PROGRESS_VA + 64'h9000, FAULT_PROGRESS_VA + 64'h00E0_0000,
              FAULT_PROGRESS_VA + 64'h0001_4000_0000, FAULT_PROGRESS_VA + 64'h0000_4000_0000_0000};
    for (int level = 0; level < 4; level++) begin
      void'(tables.slot(56'(ctx.s1_root) << 12, MODE_SV48, pages[level], level));
      item.name = $sformatf("%s level %0d", name, level);
      item.ctx = ctx;
      item.page = pages[level];
      item.level = level;
      item.span = level == 0 ? 1 : 512;
      item.fence = fence;
      items.push_back(item);
    end
  endfunction

  task automatic test_fault_progress();
    progress_case_t items[$];
    ctx_t ctx;
    ctx = world.new_ctx(0, MODE_SV48, 16'h00E5, null);
    level_cases("fault_progress", ctx, world.s1_tables, make_fence(FENCE_SFENCE_VMA, 1, 0, 1, ctx.asid, 0, 0),
                items);
    fault_progress_run("fault_progress", items);
  endtask

  task automatic test_fault_progress_vs();
    progress_case_t items[$];
    ctx_t ctx;
    tb_vm vm;
    vm = world.new_vm(MODE_SV48, 14'h0E6);
    ctx = world.new_ctx(1, MODE_SV48, 16'h00E6, vm);
    level_cases("fault_progress_vs", ctx, vm.guest_tables,
                make_fence(FENCE_HFENCE_VVMA, 1, 0, 1, ctx.asid, 1, vm.vmid), items);
    fault_progress_run("fault_progress_vs", items);
  endtask

  // Guest-page faults on the final address at G-stage levels 0 and 1, and on
  // the implicit read of a VS-stage PTE at levels 2 and 3. The fences stay out
  // of the region of the VS-stage PTE that the walk had reached.
  task automatic test_fault_progress_guest();
    progress_case_t items[$];
    progress_case_t item;
    ctx_t ctx;
    ctx_t rootless;
    tb_vm vm;
    bit [55:0] gpa;
    fence_t fence;
    vm = world.new_vm(MODE_SV48, 14'h0E7);
    ctx = world.new_ctx(1, MODE_SV48, 16'h00E7, vm);
    fence = make_fence(FENCE_HFENCE_VVMA, 1, 0, 1, ctx.asid, 1, vm.vmid);
    item.ctx = ctx;
    item.fence = fence;

    // Final address, G-stage level 0: the VS leaf is a 4 KiB page
    gpa = FAULT_PROGRESS_GPA;
    void'(world.map_g(vm, gpa, 0, make_pte(44'h00_0640_0000, PTE_LEAF_ALL)));
    void'(world.map_leaf(ctx, vm, FAULT_PROGRESS_VA, 0, make_pte(44'(gpa >> 12) + 44'd5, PTE_LEAF_ALL)));
    item.name = "fault_progress_guest final 4k";
    item.page = FAULT_PROGRESS_VA;
    item.level = 0;
    item.span = 1;
    items.push_back(item);

    // Final address, G-stage level 1: the VS leaf is a 2 MiB page
    gpa = FAULT_PROGRESS_GPA + 56'h0020_0000;
    void'(world.map_leaf(ctx, vm, FAULT_PROGRESS_VA + 64'h0040_0000, 1, make_pte(44'(gpa >> 12), PTE_LEAF_ALL)));
    item.name = "fault_progress_guest final 2m";
    item.page = FAULT_PROGRESS_VA + 64'h0040_0000;
    item.level = 1;
    item.span = 512;
    items.push_back(item);

    // Implicit read of a VS-stage level-2 PTE: the root points to a table
    // that the G stage does not map
    gpa = FAULT_PROGRESS_GPA + 56'h0000_4000_0000;
    void'(world.map_leaf(ctx, vm, FAULT_PROGRESS_VA + 64'h0000_0080_0000_0000, 3, make_pte(44'(gpa >> 12), PTE_V)));
    item.name = "fault_progress_guest implicit level 2";
    item.page = FAULT_PROGRESS_VA + 64'h0000_0080_0000_0000 + 64'h0000_0001_0000_0000;
    item.level = 2;
    item.span = 512;
    items.push_back(item);

    // Implicit read of the VS-stage root, which the G stage does not map,
    // under an ASID of its own
    rootless = ctx;
    rootless.asid = 16'h00E8;
    rootless.s1_root = 44'((FAULT_PROGRESS_GPA + 56'h0000_8000_0000) >> 12);
    item.ctx = rootless;
    item.fence.asid = rootless.asid;
    item.name = "fault_progress_guest implicit level 3";
    item.page = FAULT_PROGRESS_VA;
    item.level = 3;
    item.span = 512;
    items.push_back(item);
    fault_progress_run("fault_progress_guest", items);
  endtask

  // FAULTS THAT NO FENCE OF THE STREAM COVERS
  // The streams below fence pages inside the region of the stopping PTE, or
  // carry no address, and still cover nothing under the privileged
  // specification: an ASID never reaches a global fault, an address fence
  // reaches no implicit fault, and HFENCE.VVMA orders nothing made with a
  // Bare VS stage.

  // Guest-page fault of the final address under a global 2 MiB VS leaf,
  // fenced with the lookup's ASID and, as a control, with another one
  task automatic test_fault_progress_global();
    progress_case_t items[$];
    progress_case_t item;
    ctx_t ctx;
    tb_vm vm;
    bit [55:0] gpa;
    vm = world.new_vm(MODE_SV48, 14'h0E9);
    ctx = world.new_ctx(1, MODE_SV48, 16'h00E9, vm);
    gpa = FAULT_PROGRESS_GPA + 56'h0020_0000;
    void'(world.map_leaf(ctx, vm, FAULT_PROGRESS_VA + 64'h0040_0000, 1,
                         make_pte(44'(gpa >> 12), PTE_LEAF_ALL | PTE_G)));
    item.ctx = ctx;
    item.page = FAULT_PROGRESS_VA + 64'h0040_0000;
    item.level = 1;
    item.span = 512;
    item.in_region = 1;
    item.fence = make_fence(FENCE_HFENCE_VVMA, 1, 0, 1, ctx.asid, 1, vm.vmid);
    item.name = "fault_progress_global final 2m, its ASID";
    items.push_back(item);
    item.fence.asid = ctx.asid ^ 16'h0001;
    item.name = "fault_progress_global final 2m, another ASID";
    items.push_back(item);
    fault_progress_run("fault_progress_global", items);
  endtask

  // Implicit read of a VS-stage level-2 PTE whose table the G stage does not
  // map, fenced at other pages of that PTE's 1 GiB region
  task automatic test_fault_progress_implicit();
    progress_case_t items[$];
    progress_case_t item;
    ctx_t ctx;
    tb_vm vm;
    bit [55:0] gpa;
    vm = world.new_vm(MODE_SV48, 14'h0EB);
    ctx = world.new_ctx(1, MODE_SV48, 16'h00EB, vm);
    gpa = FAULT_PROGRESS_GPA + 56'h0000_4000_0000;
    void'(world.map_leaf(ctx, vm, FAULT_PROGRESS_VA + 64'h0000_0080_0000_0000, 3,
                         make_pte(44'(gpa >> 12), PTE_V)));
    item.ctx = ctx;
    item.page = FAULT_PROGRESS_VA + 64'h0000_0080_0000_0000 + 64'h0000_0001_0000_0000;
    item.level = 2;
    item.span = 512;
    item.in_region = 1;
    item.fence = make_fence(FENCE_HFENCE_VVMA, 1, 0, 1, ctx.asid, 1, vm.vmid);
    item.name = "fault_progress_implicit level 2";
    items.push_back(item);
    fault_progress_run("fault_progress_implicit", items);
  endtask

  // Bare VS stage whose G-stage level-1 PTE is invalid, fenced by HFENCE.VVMA
  // of the VMID without ASID at other pages of that 2 MiB region
  task automatic test_fault_progress_bare();
    progress_case_t items[$];
    progress_case_t item;
    ctx_t ctx;
    tb_vm vm;
    bit [55:0] gpa;
    vm = world.new_vm(MODE_SV48, 14'h0EA);
    ctx = world.new_ctx(1, MODE_BARE, 16'h0000, vm);
    gpa = FAULT_PROGRESS_GPA + 56'h0000_4000_0000;
    void'(world.g_tables.slot(vm.g_root, MODE_SV48, 64'(gpa), 1));
    item.ctx = ctx;
    item.page = 64'(gpa);
    item.level = 1;
    item.span = 512;
    item.in_region = 1;
    item.fence = make_fence(FENCE_HFENCE_VVMA, 1, 0, 0, 0, 1, vm.vmid);
    item.name = "fault_progress_bare g level 1";
    items.push_back(item);
    fault_progress_run("fault_progress_bare", items);
  endtask

  // Bare VS stage lookups, a translation and a fault at an invalid G-stage
  // level-0 PTE, under HFENCE.VVMA of the VMID without address or ASID
  task automatic test_fault_progress_bare_vvma();
    progress_case_t items[$];
    progress_case_t item;
    ctx_t ctx;
    tb_vm vm;
    bit [55:0] gpa;
    vm = world.new_vm(MODE_SV48, 14'h0EC);
    ctx = world.new_ctx(1, MODE_BARE, 16'h0000, vm);
    item.ctx = ctx;
    item.level = 0;
    item.in_region = 0;
    item.fence = make_fence(FENCE_HFENCE_VVMA, 0, 0, 0, 0, 1, vm.vmid);

    // Translations through G-stage 4 KiB leaves, a new page for each offset
    // because the TLBs keep the last one
    gpa = FAULT_PROGRESS_GPA + 56'h0000_0000_3000;
    for (int page = 0; page < FAULT_PROGRESS_OFFSETS; page++)
      void'(world.map_g(vm, gpa + 56'(page) * 4096, 0, make_pte(44'h00_0650_0000 + 44'(page), PTE_LEAF_ALL)));
    item.page = 64'(gpa);
    item.span = FAULT_PROGRESS_OFFSETS;
    item.fresh = 1;
    item.name = "fault_progress_bare_vvma translation";
    items.push_back(item);

    // G-stage level-0 PTE invalid, in the table of those leaves
    gpa = FAULT_PROGRESS_GPA + 56'h0000_0010_0000;
    void'(world.g_tables.slot(vm.g_root, MODE_SV48, 64'(gpa), 0));
    item.page = 64'(gpa);
    item.span = 1;
    item.fresh = 0;
    item.name = "fault_progress_bare_vvma g level 0";
    items.push_back(item);
    fault_progress_run("fault_progress_bare_vvma", items);
  endtask
