  // TEST HELPERS

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic reset_block(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    reset_count++;
  endtask

  function automatic lookup_req_t make_req(ctx_t ctx, bit [63:0] vaddr, access_e access,
                                           bit priv_s = 1'b0);
    lookup_req_t request;
    request = '0;
    request.ctx = ctx;
    request.vaddr = vaddr;
    request.access = access;
    request.priv_s = priv_s;
    return request;
  endfunction

  function automatic void send(int port, lookup_req_t request);
    void'(agents[port].items.try_put(request));
  endfunction

  function automatic bit all_idle();
    foreach (agents[p]) if (!agents[p].idle()) return 0;
    return sb.outstanding == 0;
  endfunction

  task automatic drain(int limit);
    int waited;
    waited = 0;
    while (!all_idle() && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (!all_idle()) begin
      sb.report_missing(cycle);
      sb.fail($sformatf("traffic did not drain within %0d cycles", limit));
      foreach (agents[p]) agents[p].drop_pending();
    end
  endtask

  // One lookup alone; returns its latency
  task automatic single(int port, lookup_req_t request, output longint unsigned latency);
    send(port, request);
    drain(20000);
    latency = last_latency[port];
  endtask

  task automatic wait_fences(int limit);
    int waited;
    bit busy;
    waited = 0;
    busy = 1;
    while (busy && waited < limit) begin
      busy = 0;
      foreach (fencers[c]) if (!fencers[c].idle()) busy = 1;
      if (far.req_valid || far.to_send.num() != 0) busy = 1;
      if (busy) begin
        @(negedge clk);
        waited++;
      end
    end
    if (busy) begin
      foreach (fencers[c])
        if (!fencers[c].idle())
          sb.fail($sformatf("core %0d fence kind %0d addr %h not done within %0d cycles", c,
                            fencers[c].current.kind, fencers[c].current.addr, limit));
      if (far.req_valid) sb.fail("incoming cross-cluster request not acknowledged");
    end
  endtask

  function automatic void start_traffic(int per_port, int idle_percent);
    foreach (agents[p]) begin
      agents[p].traffic = traffic;
      agents[p].budget = per_port;
      agents[p].idle_percent = idle_percent;
    end
  endfunction

  function automatic fence_t make_fence(fence_e kind, bit has_addr, bit [63:0] addr, bit has_asid,
                                        bit [ASID_W-1:0] asid, bit has_vmid,
                                        bit [VMID_W-1:0] vmid);
    fence_t item;
    item = '0;
    item.kind = kind;
    item.has_addr = has_addr;
    item.addr = addr;
    item.has_asid = has_asid;
    item.asid = asid;
    item.has_vmid = has_vmid;
    item.vmid = vmid;
    return item;
  endfunction

  // The fence that covers a write to this leaf
  function automatic fence_t covering_fence(leaf_rec_t leaf, bit by_address);
    case (leaf.scope.space)
      SPACE_S1:
        return make_fence(FENCE_SFENCE_VMA, by_address, leaf.scope.base, !leaf.scope.global_page,
                          leaf.scope.asid, 0, 0);
      SPACE_VS:
        return make_fence(FENCE_HFENCE_VVMA, by_address, leaf.scope.base, !leaf.scope.global_page,
                          leaf.scope.asid, 1, leaf.scope.vmid);
      default:
        return make_fence(FENCE_HFENCE_GVMA, by_address, leaf.scope.base, 0, 0, 1,
                          leaf.scope.vmid);
    endcase
  endfunction

  // A changed copy of a leaf: other frame, other permissions, or invalid
  function automatic bit [63:0] mutate(bit [63:0] pte);
    case ($urandom_range(3))
      0: return pte ^ (64'd1 << (10 + 9 * 3 + $urandom_range(5)));
      1: return pte ^ (64'd1 << (1 + $urandom_range(2)));
      2: return pte & ~PTE_V;
      default: return pte ^ PTE_D;
    endcase
  endfunction

  // One lookup of a page from every port, ahead of other traffic
  function automatic void touch(ctx_t ctx, bit [63:0] vaddr);
    for (int p = 0; p < NUM_PORTS; p++)
      send(p, make_req(ctx, vaddr + 64'($urandom_range(4095)), p % 2 ? ACCESS_FETCH : ACCESS_LOAD,
                       1'($urandom)));
  endfunction

  task automatic mutate_random_leaf(bit fenced, int fence_limit);
    leaf_rec_t leaf;
    bit [63:0] value;
    bit first_stage;
    if (world.leaves.size() == 0) return;
    leaf = world.leaves[$urandom_range(world.leaves.size() - 1)];
    first_stage = leaf.scope.space != SPACE_G;

    // Cache the old translation everywhere first
    if (fenced && first_stage) begin
      touch(leaf.ctx, leaf.scope.base);
      wait_cycles(150);
    end
    value = mutate(mem.read(leaf.addr));
    mem.write(leaf.addr, value, leaf.scope);
    if (fenced) begin
      int core;
      core = $urandom_range(NUM_CORES - 1);
      void'(fencers[core].items.try_put(covering_fence(leaf, $urandom_range(1))));
      wait_fences(fence_limit);
      if (first_stage) touch(leaf.ctx, leaf.scope.base);
    end
  endtask

  // The mixed world used by the random tests
  tb_vm vm_sv39x4;
  tb_vm vm_sv48x4;
  tb_vm vm_bare;
  tb_vm vm_giant_1g;
  tb_vm vm_giant_512g;

  function automatic void build_mixed_world(int leaves);
    ctx_t ctx;
    vm_sv39x4 = world.new_vm(MODE_SV39, 14'h005);
    vm_sv48x4 = world.new_vm(MODE_SV48, 14'h006);
    vm_bare = world.new_vm(MODE_BARE, 14'h007);
    ctx = world.new_ctx(0, MODE_SV39, 16'h0001, null);
    world.populate(ctx, null, leaves);
    ctx = world.new_ctx(0, MODE_SV48, 16'h0002, null);
    world.populate(ctx, null, leaves);
    ctx = world.new_ctx(0, MODE_BARE, 16'h0000, null);
    world.populate(ctx, null, leaves / 4);
    ctx = world.new_ctx(1, MODE_SV39, 16'h0003, vm_sv39x4);
    world.populate(ctx, vm_sv39x4, leaves);
    ctx = world.new_ctx(1, MODE_SV48, 16'h0004, vm_sv48x4);
    world.populate(ctx, vm_sv48x4, leaves);
    ctx = world.new_ctx(1, MODE_SV39, 16'h0008, vm_sv48x4);
    world.populate(ctx, vm_sv48x4, leaves);
    ctx = world.new_ctx(1, MODE_BARE, 16'h0000, vm_sv48x4);
    world.populate(ctx, vm_sv48x4, leaves / 2);
    ctx = world.new_ctx(1, MODE_BARE, 16'h0000, vm_sv39x4);
    world.populate(ctx, vm_sv39x4, leaves / 2);
    ctx = world.new_ctx(1, MODE_SV48, 16'h0009, vm_bare);
    world.populate(ctx, vm_bare, leaves);
    ctx = world.new_ctx(1, MODE_BARE, 16'h0000, vm_bare);
    world.populate(ctx, vm_bare, leaves / 4);
    ctx = world.new_ctx(1, MODE_SV39, 16'h000A, vm_bare);
    world.populate(ctx, vm_bare, leaves / 2);
    ctx = world.new_ctx(1, MODE_SV48, 16'h000B, vm_sv39x4);
    world.populate(ctx, vm_sv39x4, leaves / 2);

    // Guests over G-stage superpages only: 1 GiB leaves, and one 512 GiB leaf
    vm_giant_1g = world.new_vm(MODE_SV39, 14'h00A);
    for (int i = 0; i < 4; i++)
      void'(world.map_g(vm_giant_1g, 56'(i) << 30, 2,
                        make_pte(world.random_frame(2, 0), tb_world::random_flags(1))));
    ctx = world.new_ctx(1, MODE_SV39, 16'h000C, vm_giant_1g);
    world.populate(ctx, vm_giant_1g, leaves / 2);
    ctx = world.new_ctx(1, MODE_SV48, 16'h000E, vm_giant_1g);
    world.populate(ctx, vm_giant_1g, leaves / 2);
    vm_giant_512g = world.new_vm(MODE_SV48, 14'h00B);
    void'(world.map_g(vm_giant_512g, 56'h80_0000_0000, 3, make_pte(world.random_frame(3, 0), PTE_LEAF_ALL)));
    ctx = world.new_ctx(1, MODE_SV48, 16'h000D, vm_giant_512g);
    world.data_gpa = 56'h80_1000_0000;
    world.populate(ctx, vm_giant_512g, leaves / 2);
    ctx = world.new_ctx(1, MODE_BARE, 16'h0000, vm_giant_512g);
    world.populate(ctx, vm_giant_512g, leaves / 4);
    world.data_gpa = GUEST_DATA_GPA;
  endfunction

  // TESTS
  task automatic test_smoke();
    tb_vm vm39;
    tb_vm vm48;
    tb_vm vmb;
    ctx_t bare;
    ctx_t sv39;
    ctx_t sv48;
    ctx_t g39;
    ctx_t g48;
    ctx_t vs_bare;
    ctx_t g_bare;
    ctx_t both_bare;
    lookup_req_t requests[$];
    longint unsigned latency;
    bit [63:0] user_rwx;
    user_rwx = PTE_LEAF_ALL;
    vm39 = world.new_vm(MODE_SV39, 14'h011);
    vm48 = world.new_vm(MODE_SV48, 14'h012);
    vmb = world.new_vm(MODE_BARE, 14'h013);
    bare = world.new_ctx(0, MODE_BARE, 0, null);
    sv39 = world.new_ctx(0, MODE_SV39, 16'h0021, null);
    sv48 = world.new_ctx(0, MODE_SV48, 16'h0022, null);
    g39 = world.new_ctx(1, MODE_SV39, 16'h0023, vm39);
    g48 = world.new_ctx(1, MODE_SV48, 16'h0024, vm48);
    vs_bare = world.new_ctx(1, MODE_BARE, 0, vm48);
    g_bare = world.new_ctx(1, MODE_SV39, 16'h0025, vmb);
    both_bare = world.new_ctx(1, MODE_BARE, 0, vmb);

    void'(world.map_leaf(sv39, null, 64'h0000_0000_1234_5000, 0, make_pte(44'h00_0123_4567, user_rwx)));
    void'(world.map_leaf(sv39, null, 64'h0000_0000_4020_0000, 1, make_pte(44'h00_0abc_de00, user_rwx)));
    void'(world.map_leaf(sv39, null, 64'hFFFF_FFC0_4000_0000, 2, make_pte(44'h00_0780_0000, PTE_V | PTE_R | PTE_X | PTE_A)));
    void'(world.map_leaf(sv48, null, 64'h0000_1234_5678_9000, 0, make_pte(44'h00_0555_5555, user_rwx)));
    void'(world.map_leaf(sv48, null, 64'h0000_7F80_0000_0000, 3, make_pte(44'h00_8000_0000, user_rwx)));
    void'(world.map_leaf(g39, vm39, 64'h0000_0000_0040_3000, 0, make_pte(44'h00_0002_0003, user_rwx)));
    void'(world.map_g(vm39, 56'h0000_2000_3000, 0, make_pte(44'h00_0777_0003, user_rwx)));
    void'(world.map_leaf(g48, vm48, 64'h0000_0100_0020_0000, 1, make_pte(44'h00_0003_0000, user_rwx)));
    void'(world.map_g(vm48, 56'h0000_3000_0000, 1, make_pte(44'h00_0999_0000, user_rwx)));
    void'(world.map_g(vm48, 56'h0000_1000_5000, 0, make_pte(44'h00_0666_0005, user_rwx)));
    void'(world.map_leaf(g_bare, vmb, 64'h0000_0000_0010_0000, 0, make_pte(44'h00_0044_4444, user_rwx)));

    requests.push_back(make_req(bare, 64'h0000_00AB_CDEF_1234, ACCESS_LOAD));
    requests.push_back(make_req(bare, 64'h0100_0000_0000_1000, ACCESS_LOAD));
    requests.push_back(make_req(sv39, 64'h0000_0000_1234_5678, ACCESS_LOAD));
    requests.push_back(make_req(sv39, 64'h0000_0000_1234_5678, ACCESS_STORE));
    requests.push_back(make_req(sv39, 64'h0000_0000_403F_F008, ACCESS_LOAD));
    requests.push_back(make_req(sv39, 64'hFFFF_FFC0_4123_4000, ACCESS_LOAD, 1));
    requests.push_back(make_req(sv39, 64'hFFFF_FFC0_4123_4000, ACCESS_STORE, 1));
    requests.push_back(make_req(sv39, 64'h0000_0040_0000_0000, ACCESS_LOAD));
    requests.push_back(make_req(sv39, 64'h0000_0000_7777_7000, ACCESS_LOAD));
    requests.push_back(make_req(sv48, 64'h0000_1234_5678_9ABC, ACCESS_LOAD));
    requests.push_back(make_req(sv48, 64'h0000_7F81_2345_6000, ACCESS_STORE));
    requests.push_back(make_req(sv48, 64'h0001_0000_0000_0000, ACCESS_LOAD));
    requests.push_back(make_req(g39, 64'h0000_0000_0040_3ABC, ACCESS_LOAD));
    requests.push_back(make_req(g39, 64'h0000_0000_0040_4000, ACCESS_LOAD));
    requests.push_back(make_req(g48, 64'h0000_0100_0023_4560, ACCESS_STORE));
    requests.push_back(make_req(vs_bare, 64'h0000_0000_1000_5010, ACCESS_LOAD));
    requests.push_back(make_req(vs_bare, 64'h0000_0000_1000_6010, ACCESS_LOAD));
    requests.push_back(make_req(vs_bare, 64'h0004_0000_0000_0000, ACCESS_LOAD));
    requests.push_back(make_req(g_bare, 64'h0000_0000_0010_0FF8, ACCESS_LOAD));
    requests.push_back(make_req(both_bare, 64'h0000_1111_2222_3000, ACCESS_LOAD));

    reset_block(5);
    foreach (requests[i]) begin
      model_rsp_t expected[$];
      single(2 * (i % NUM_CORES), requests[i], latency);
      // The same page again, now from the L1
      sb.model.legal_answers(requests[i], cycle, cycle, expected);
      single(2 * (i % NUM_CORES), requests[i], latency);
      if (expected[0].rsp.fault == FAULT_NONE)
        sb.check(latency == L1_HIT_CYCLES,
                 $sformatf("smoke lookup %0d repeated: L1 hit answered after %0d cycles", i, latency));
    end

    // Fetch on an instruction port
    single(1, make_req(sv39, 64'h0000_0000_1234_5000, ACCESS_FETCH), latency);
    single(3, make_req(sv39, 64'hFFFF_FFC0_4000_0000, ACCESS_FETCH, 1), latency);
    single(5, make_req(g48, 64'h0000_0100_0020_0000, ACCESS_FETCH), latency);
  endtask

  task automatic test_random();
    build_mixed_world(40);
    axi.latency = 20;
    axi.jitter = 20;
    axi.ar_ready_percent = 80;
    reset_block(5);
    start_traffic(120, 20);
    for (int i = 0; i < 20; i++) begin
      wait_cycles(80);
      mutate_random_leaf(0, 0);
    end
    drain(40000);
  endtask

  // Guest superpages split over smaller host pages
  task automatic test_guest_2m_host_4k();
    tb_vm vm;
    ctx_t guest;
    bit [63:0] flags;
    flags = PTE_LEAF_ALL;
    vm = world.new_vm(MODE_SV39, 14'h021);
    guest = world.new_ctx(1, MODE_SV39, 16'h0031, vm);

    // Guest 2 MiB page over host 4 KiB pages, some pieces missing or read-only
    void'(world.map_leaf(guest, vm, 64'h0000_0000_0060_0000, 1, make_pte(44'h00_0002_0000, flags)));
    for (int i = 0; i < 512; i++) begin
      bit [63:0] g_flags;
      g_flags = flags;
      if (i % 37 == 5) continue;
      if (i % 11 == 3) g_flags &= ~PTE_W;
      void'(world.map_g(vm, 56'h0000_2000_0000 + 56'(i) * 4096, 0,
                        make_pte(44'h00_0500_0000 + 44'((i * 97) % 512) * 2, g_flags)));
    end
    traffic.add(guest, 64'h0000_0000_0060_0000, 1);

    // Guest 1 GiB page over host 2 MiB pages
    void'(world.map_leaf(guest, vm, 64'h0000_0000_8000_0000, 2, make_pte(44'h00_0004_0000, flags)));
    for (int i = 0; i < 512; i++)
      void'(world.map_g(vm, 56'h0000_4000_0000 + 56'(i) * 56'h20_0000, 1,
                        make_pte(44'h00_0600_0000 + 44'((i * 131) % 512) * 512, flags)));
    traffic.add(guest, 64'h0000_0000_8000_0000, 2);
    traffic.spread_pages = 512;
    traffic.attribute_percent = 10;

    reset_block(5);
    start_traffic(200, 10);
    drain(40000);
    // Second pass hits in the L1 and L2
    start_traffic(200, 10);
    drain(40000);
  endtask

  // Two cores missing on one page in one cycle
  int pairs_shared;  // pairs whose two misses both reached the tracker

  task automatic pair(int port_a, lookup_req_t a, int port_b, lookup_req_t b);
    int walks_before;
    int misses_before;
    int walk_count;
    walks_before = walk_monitor().walks_of(a.ctx, a.vaddr);
    misses_before = walk_monitor().misses_of(a.ctx, a.vaddr);
    @(negedge clk);
    send(port_a, a);
    send(port_b, b);
    drain(20000);
    sb.check(last_accept[port_a] == last_accept[port_b],
             $sformatf("pair on ports %0d and %0d accepted in cycles %0d and %0d", port_a, port_b,
                       last_accept[port_a], last_accept[port_b]));

    // The page is cold, so exactly one walk answers both
    walk_count = walk_monitor().walks_of(a.ctx, a.vaddr) - walks_before;
    sb.check(walk_count == 1,
             $sformatf("pair on ports %0d and %0d, page %h: %0d walks started, one expected", port_a, port_b,
                       a.vaddr, walk_count));
    if (walk_monitor().misses_of(a.ctx, a.vaddr) - misses_before >= 2) pairs_shared++;
  endtask

  task automatic test_coalesce();
    tb_vm vm;
    ctx_t host;
    ctx_t guest;
    bit [63:0] clean;
    bit [63:0] exec_only;
    bit [63:0] page;
    clean = PTE_V | PTE_R | PTE_W | PTE_U | PTE_A;
    exec_only = PTE_V | PTE_X | PTE_U | PTE_A | PTE_D;
    vm = world.new_vm(MODE_SV48, 14'h031);
    host = world.new_ctx(0, MODE_SV39, 16'h0041, null);
    guest = world.new_ctx(1, MODE_SV48, 16'h0042, vm);
    enforce_walks();
    reset_block(5);
    for (int round = 0; round < 4; round++) begin
      for (int order = 0; order < 2; order++) begin
        int data_a;
        int data_b;
        data_a = order ? 6 : 2;
        data_b = order ? 2 : 6;
        // V=0, clean page: store and load
        page = 64'h0000_0000_1000_0000 + 64'(round * 16 + order * 4) * 4096;
        void'(world.map_leaf(host, null, page, 0, make_pte(44'h00_0100_0000 + 44'(page >> 12), clean)));
        pair(data_a, make_req(host, page + 8, ACCESS_STORE), data_b, make_req(host, page + 16, ACCESS_LOAD));
        // V=0, execute-only page: fetch and load
        page += 4096;
        void'(world.map_leaf(host, null, page, 0, make_pte(44'h00_0100_0000 + 44'(page >> 12), exec_only)));
        pair(data_a + 1, make_req(host, page, ACCESS_FETCH), data_b, make_req(host, page + 32, ACCESS_LOAD));
        // V=1, clean in the G stage
        page += 4096;
        void'(world.map_leaf(guest, vm, page, 0, make_pte(44'h00_0001_0000 + 44'(page[23:12]), PTE_LEAF_ALL)));
        void'(world.map_g(vm, (56'h00_0001_0000 + 56'(page[23:12])) << 12, 0,
                          make_pte(44'h00_0200_0000 + 44'(page >> 12), clean)));
        pair(data_a, make_req(guest, page, ACCESS_LOAD), data_b, make_req(guest, page + 8, ACCESS_AMO));
        // V=1, execute-only in the VS stage, then with MXR
        page += 4096;
        void'(world.map_leaf(guest, vm, page, 0, make_pte(44'h00_0001_0000 + 44'(page[23:12]), exec_only)));
        void'(world.map_g(vm, (56'h00_0001_0000 + 56'(page[23:12])) << 12, 0,
                          make_pte(44'h00_0200_0000 + 44'(page >> 12), PTE_LEAF_ALL)));
        begin
          lookup_req_t load;
          load = make_req(guest, page, ACCESS_LOAD);
          load.vs_mxr = round[0];
          pair(data_a, load, data_b + 1, make_req(guest, page, ACCESS_FETCH));
        end
      end
    end
    // Both misses of most pairs must reach the tracker, or coalescing goes unchecked
    sb.check(pairs_shared >= 16,
             $sformatf("coalesce: %0d of 32 pairs brought both misses to the tracker, at least 16 needed",
                       pairs_shared));
    check_walks("coalesce", 16);
  endtask

  // One virtual page under many contexts, so entries differ only in their tags
  task automatic test_context_alias();
    tb_vm vm_a;
    tb_vm vm_b;
    ctx_t contexts[$];
    bit [63:0] base;
    base = 64'h0000_0000_1000_0000;
    vm_a = world.new_vm(MODE_SV48, 14'h081);
    vm_b = world.new_vm(MODE_SV48, 14'h082);
    contexts.push_back(world.new_ctx(0, MODE_SV39, 16'h0005, null));
    contexts.push_back(world.new_ctx(0, MODE_SV39, 16'h0006, null));
    contexts.push_back(world.new_ctx(0, MODE_SV48, 16'h0007, null));
    contexts.push_back(world.new_ctx(0, MODE_BARE, 16'h0000, null));
    contexts.push_back(world.new_ctx(1, MODE_SV39, 16'h0005, vm_a));
    contexts.push_back(world.new_ctx(1, MODE_SV39, 16'h0006, vm_a));
    contexts.push_back(world.new_ctx(1, MODE_BARE, 16'h0000, vm_a));
    contexts.push_back(world.new_ctx(1, MODE_SV39, 16'h0005, vm_b));
    contexts.push_back(world.new_ctx(1, MODE_BARE, 16'h0000, vm_b));
    foreach (contexts[i]) begin
      for (int page = 0; page < 16; page++) begin
        bit [63:0] vaddr;
        int level;
        vaddr = base + 64'(page) * 4096;
        level = (page == 0 && i % 3 == 0) ? 1 : 0;
        if (contexts[i].s1_mode != MODE_BARE) begin
          bit [43:0] frame;
          frame = 44'h00_0001_0000 + 44'(i * 64 + page) * (level ? 512 : 1);
          if (!contexts[i].v) frame = 44'h00_0100_0000 + 44'(i * 64 + page) * (level ? 512 : 1);
          void'(world.map_leaf(contexts[i], contexts[i].v ? (contexts[i].vmid == vm_a.vmid ? vm_a : vm_b) : null,
                               vaddr & ~(world.level_size(level) - 1), level,
                               make_pte(frame, page % 5 == 4 ? PTE_LEAF_ALL & ~PTE_W : PTE_LEAF_ALL)));
        end
        traffic.add(contexts[i], vaddr, 0);
      end
    end
    // G stage of both guests: their frames and the guest-physical pages named by the Bare contexts
    void'(world.map_g(vm_a, 56'h0000_0000_0000_0000, 2, make_pte(44'h00_0080_0000, PTE_LEAF_ALL)));
    void'(world.map_g(vm_b, 56'h0000_0000_0000_0000, 2, make_pte(44'h00_00C0_0000, PTE_LEAF_ALL & ~PTE_X)));
    traffic.spread_pages = 1;
    axi.latency = 20;
    reset_block(5);
    start_traffic(250, 10);
    drain(40000);
  endtask

  // More pages than the L2 holds, with more superpages than its arrays hold
  task automatic test_l2_capacity();
    ctx_t ctx;
    bit [63:0] base;
    bit [63:0] super_base;
    base = 64'h0000_0000_4000_0000;
    super_base = 64'h0000_0040_0000_0000;
    ctx = world.new_ctx(0, MODE_SV48, 16'h0063, null);
    for (int i = 0; i < 3072; i++) begin
      void'(world.map_leaf(ctx, null, base + 64'(i) * 4096, 0,
                           make_pte(44'h00_0320_0000 + 44'(i), PTE_LEAF_ALL)));
      traffic.add(ctx, base + 64'(i) * 4096, 0);
    end
    for (int i = 0; i < 256; i++) begin
      void'(world.map_leaf(ctx, null, super_base + 64'(i) * 64'h20_0000, 1,
                           make_pte(44'h00_0400_0000 + 44'(i) * 512, PTE_LEAF_ALL)));
      traffic.add(ctx, super_base + 64'(i) * 64'h20_0000, 1);
    end
    traffic.spread_pages = 512;
    axi.latency = 4;
    axi.jitter = 4;
    reset_block(5);
    start_traffic(150, 0);
    drain(40000);
  endtask

  // Many ports and lookups on a few cold pages at once
  localparam int COALESCE_STORM_JOINS = 128;  // one joined miss for each page of each round

  task automatic test_coalesce_storm();
    tb_vm vm;
    ctx_t host;
    ctx_t guest;
    bit [63:0] flag_mix[6];
    flag_mix[0] = PTE_LEAF_ALL;
    flag_mix[1] = PTE_LEAF_ALL & ~PTE_D;
    flag_mix[2] = PTE_V | PTE_X | PTE_U | PTE_A | PTE_D;
    flag_mix[3] = PTE_V | PTE_R | PTE_U | PTE_A;
    flag_mix[4] = (PTE_LEAF_ALL & ~PTE_U);
    flag_mix[5] = PTE_LEAF_ALL & ~PTE_A;
    vm = world.new_vm(MODE_SV39, 14'h091);
    host = world.new_ctx(0, MODE_SV39, 16'h00C1, null);
    guest = world.new_ctx(1, MODE_SV48, 16'h00C2, vm);
    void'(world.map_g(vm, 56'h0, 2, make_pte(44'h00_0060_0000, PTE_LEAF_ALL)));
    void'(world.map_g(vm, 56'h4000_0000, 2, make_pte(44'h00_0070_0000, PTE_LEAF_ALL & ~PTE_D)));
    axi.latency = 50;
    axi.jitter = 10;
    enforce_walks();
    reset_block(5);
    for (int round = 0; round < 16; round++) begin
      ctx_t ctx;
      bit [63:0] pages[8];
      ctx = round % 2 ? guest : host;
      foreach (pages[i]) begin
        pages[i] = 64'h0000_0000_2000_0000 + 64'(round * 8 + i) * 4096;
        void'(world.map_leaf(ctx, round % 2 ? vm : null, pages[i], 0,
                             make_pte((round % 4 == 1 ? 44'h00_0004_0000 : 44'h00_0001_0000) +
                                      44'(round * 8 + i), flag_mix[(round + i) % 6])));
      end
      @(negedge clk);
      for (int p = 0; p < NUM_PORTS; p++)
        for (int k = 0; k < 6; k++) begin
          lookup_req_t request;
          access_e access;
          access = p % 2 ? ACCESS_FETCH : access_e'($urandom_range(2));
          request = make_req(ctx, pages[$urandom_range(7)] + 64'($urandom_range(4095)), access,
                             1'($urandom));
          request.sum = 1'($urandom);
          request.mxr = 1'($urandom);
          request.vs_mxr = 1'($urandom);
          request.hlvx = ctx.v && access == ACCESS_LOAD && $urandom_range(3) == 0;
          send(p, request);
        end
      drain(20000);
    end
    check_walks("coalesce_storm", COALESCE_STORM_JOINS);
  endtask

  // G-stage permissions on the implicit reads of VS-stage page tables
  task automatic test_implicit_g_perm();
    bit [63:0] table_flags[5];
    longint unsigned latency;
    table_flags[0] = PTE_V | PTE_X | PTE_U | PTE_A | PTE_D;           // execute-only
    table_flags[1] = PTE_V | PTE_R | PTE_X | PTE_U | PTE_A;           // readable, clean
    table_flags[2] = PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D;   // no U
    table_flags[3] = PTE_V | PTE_R | PTE_U | PTE_D;                   // no A
    table_flags[4] = PTE_V | PTE_R | PTE_U | PTE_A | PTE_D;           // read-only
    reset_block(5);
    foreach (table_flags[k]) begin
      tb_vm vm;
      ctx_t guest;
      bit [55:0] table_gpa;
      bit [55:0] table_hpa;
      vm = world.new_vm(k % 2 ? MODE_SV48 : MODE_SV39, 14'h0B0 + 14'(k));
      guest = world.new_ctx(1, MODE_SV39, 16'h00E0 + 16'(k), vm);
      // Root entry 2 points at a level-1 table in its own G-stage page
      table_gpa = 56'h0000_3400_0000 + 56'(k) * 56'h1000;
      table_hpa = 56'h0000_7400_0000 + 56'(k) * 56'h1000;
      mem.poke((56'(guest.s1_root) << 12) + GUEST_POOL_OFFSET + 8 * 2, make_pte(44'(table_gpa >> 12), PTE_V));
      void'(world.map_g(vm, table_gpa, 0, make_pte(44'(table_hpa >> 12), table_flags[k])));
      for (int i = 0; i < 4; i++)
        mem.poke(table_hpa + 56'(i) * 8, make_pte(44'h00_0002_0000 + 44'(i) * 512, PTE_LEAF_ALL));
      void'(world.map_g(vm, 56'h0000_2000_0000, 1, make_pte(44'h00_0A00_0000, PTE_LEAF_ALL)));
      for (int i = 0; i < 4; i++) begin
        lookup_req_t request;
        request = make_req(guest, 64'h0000_0000_8000_0000 + 64'(i) * 64'h20_0000 + 64'h1230,
                           i % 2 ? ACCESS_STORE : ACCESS_LOAD);
        request.mxr = i[1];
        single(2 * (i % NUM_CORES), request, latency);
      end
    end
  endtask

  // Misaligned superpages in each stage
  task automatic test_misaligned();
    tb_vm vm;
    ctx_t host;
    ctx_t guest;
    ctx_t vs_bare;
    ctx_t guest_bad_table;
    tb_vm vm_bad;
    bit [63:0] flags;
    longint unsigned latency;
    flags = PTE_LEAF_ALL;
    vm = world.new_vm(MODE_SV39, 14'h041);
    host = world.new_ctx(0, MODE_SV48, 16'h0051, null);
    guest = world.new_ctx(1, MODE_SV39, 16'h0052, vm);
    vs_bare = world.new_ctx(1, MODE_BARE, 0, vm);

    // V=0: misaligned 2 MiB, 1 GiB and 512 GiB leaves
    void'(world.map_leaf(host, null, 64'h0000_0000_0020_0000, 1, make_pte(44'h00_0000_0201, flags)));
    void'(world.map_leaf(host, null, 64'h0000_0000_4000_0000, 2, make_pte(44'h00_0004_0100, flags)));
    void'(world.map_leaf(host, null, 64'h0000_0080_0000_0000, 3, make_pte(44'h00_0800_1000, flags)));
    // VS stage: misaligned 2 MiB guest leaf
    void'(world.map_leaf(guest, vm, 64'h0000_0000_0020_0000, 1, make_pte(44'h00_0001_0010, flags)));
    // G stage: misaligned 2 MiB host leaf under an aligned guest 4 KiB page
    void'(world.map_leaf(guest, vm, 64'h0000_0000_0040_0000, 0, make_pte(44'h00_0003_0005, flags)));
    void'(world.map_g(vm, 56'h0000_3000_0000, 1, make_pte(44'h00_0700_0004, flags)));
    // G stage: misaligned 1 GiB host leaf seen through a Bare VS stage
    void'(world.map_g(vm, 56'h0001_0000_0000, 2, make_pte(44'h00_0800_0200, flags)));
    // G stage: misaligned 2 MiB host leaf over a guest page-table page
    vm_bad = world.new_vm(MODE_SV39, 14'h042);
    guest_bad_table = world.new_ctx(1, MODE_SV39, 16'h0053, vm_bad);
    begin
      bit [55:0] root_gpa;
      bit [55:0] table_gpa;
      root_gpa = 56'(guest_bad_table.s1_root) << 12;
      table_gpa = 56'h0000_3800_0000;
      mem.poke(root_gpa + GUEST_POOL_OFFSET + 8 * 3, make_pte(44'(table_gpa >> 12), PTE_V));
      void'(world.map_g(vm_bad, table_gpa, 1, make_pte(44'h00_0900_0003, flags)));
    end

    reset_block(5);
    for (int i = 0; i < 4; i++) begin
      bit [63:0] offset;
      offset = 64'($urandom_range(511)) << 12 | 64'($urandom_range(4095) & ~7);
      single(0, make_req(host, 64'h0000_0000_0020_0000 + (offset & 64'h1F_FFFF), ACCESS_LOAD), latency);
      single(2, make_req(host, 64'h0000_0000_4000_0000 + offset, ACCESS_STORE), latency);
      single(4, make_req(host, 64'h0000_0080_0000_0000 + offset, ACCESS_LOAD), latency);
      single(6, make_req(guest, 64'h0000_0000_0020_0000 + (offset & 64'h1F_FFFF), ACCESS_LOAD), latency);
      single(8, make_req(guest, 64'h0000_0000_0040_0000 + (offset & 64'hFFF), ACCESS_LOAD), latency);
      single(9, make_req(guest, 64'h0000_0000_0040_0000 + (offset & 64'hFFC), ACCESS_FETCH), latency);
      single(10, make_req(vs_bare, 64'h0000_0001_0000_0000 + offset, ACCESS_LOAD), latency);
      single(12, make_req(guest_bad_table, 64'h0000_0000_C000_0000 + offset, ACCESS_LOAD), latency);
    end
  endtask

  task automatic test_axi_backpressure();
    build_mixed_world(30);
    axi.latency = 30;
    axi.jitter = 60;
    axi.ar_ready_percent = 20;
    axi.r_valid_percent = 50;
    reset_block(5);
    start_traffic(50, 10);
    drain(60000);
  endtask

  task automatic test_axi_error();
    build_mixed_world(30);
    // Error lines under some leaves and some table pages
    foreach (world.leaves[i])
      if ($urandom_range(5) == 0)
        mem.line_resp[world.leaves[i].addr[55:6]] = $urandom_range(1) ? RESP_SLVERR : RESP_DECERR;
    for (int i = 0; i < 6; i++)
      mem.line_resp[(HOST_G_TABLES + 56'($urandom_range(40)) * 4096 + 56'($urandom_range(63)) * 64) >> 6] = RESP_SLVERR;
    for (int i = 0; i < 6; i++)
      mem.line_resp[(HOST_S1_TABLES + 56'($urandom_range(40)) * 4096 + 56'($urandom_range(63)) * 64) >> 6] = RESP_DECERR;
    axi.latency = 15;
    axi.jitter = 15;
    reset_block(5);
    start_traffic(90, 10);
    drain(40000);
    sb.check(axi.error_beats > 0, "no error response was returned");
  endtask

  // Sv39 V=0 context with consecutive 4 KiB pages
  function automatic ctx_t flat_world(int pages, bit [63:0] base);
    ctx_t ctx;
    ctx = world.new_ctx(0, MODE_SV39, 16'h0061, null);
    for (int i = 0; i < pages; i++)
      void'(world.map_leaf(ctx, null, base + 64'(i) * 4096, 0,
                           make_pte(44'h00_0300_0000 + 44'(i), PTE_LEAF_ALL)));
    return ctx;
  endfunction

  task automatic warm(ctx_t ctx, bit [63:0] base, int pages);
    for (int i = 0; i < pages; i++)
      send(2 * (i % NUM_CORES), make_req(ctx, base + 64'(i) * 4096, ACCESS_LOAD));
    drain(100000);
  endtask

  // All MSHRs missing on slow memory while other ports hit in the L2
  task automatic test_mshr_flood();
    ctx_t ctx;
    bit [63:0] hot;
    bit [63:0] cold;
    int worst;
    hot = 64'h0000_0000_1000_0000;
    cold = 64'h0000_0000_2000_0000;
    ctx = flat_world(256, hot);
    for (int i = 0; i < 1024; i++)
      void'(world.map_leaf(ctx, null, cold + 64'(i) * 4096, 0,
                           make_pte(44'h00_0310_0000 + 44'(i), PTE_LEAF_ALL)));
    axi.latency = 10;
    axi.jitter = 0;
    reset_block(5);
    warm(ctx, hot, 256);

    // Every port misses four times on distinct pages
    axi.latency = 300;
    @(negedge clk);
    for (int p = 0; p < NUM_PORTS; p++)
      for (int k = 0; k < L1_MSHRS; k++)
        send(p, make_req(ctx, cold + 64'(p * L1_MSHRS + k) * 4096,
                         p % 2 ? ACCESS_FETCH : ACCESS_LOAD));
    drain(20000);

    // Fourteen ports flood, two ports hit in the L2
    for (int p = 0; p < NUM_PORTS - 2; p++)
      for (int k = 0; k < 2 * L1_MSHRS; k++)
        send(p, make_req(ctx, cold + 64'(64 + p * 2 * L1_MSHRS + k) * 4096,
                         p % 2 ? ACCESS_FETCH : ACCESS_LOAD));
    wait_cycles(100);
    sb.port_max_slow[NUM_PORTS-2] = 0;
    sb.port_max_slow[NUM_PORTS-1] = 0;
    sb.port_slow_answers[NUM_PORTS-2] = 0;
    sb.port_slow_answers[NUM_PORTS-1] = 0;
    for (int i = 0; i < 400; i++) begin
      @(negedge clk);
      for (int port = NUM_PORTS - 2; port < NUM_PORTS; port++)
        if (agents[port].items.num() == 0 && agents[port].busy < 2)
          send(port, make_req(ctx, hot + 64'($urandom_range(255)) * 4096,
                              port % 2 ? ACCESS_FETCH : ACCESS_LOAD));
    end
    worst = sb.port_max_slow[NUM_PORTS-2] > sb.port_max_slow[NUM_PORTS-1] ?
            sb.port_max_slow[NUM_PORTS-2] : sb.port_max_slow[NUM_PORTS-1];
    sb.check(sb.port_slow_answers[NUM_PORTS-2] + sb.port_slow_answers[NUM_PORTS-1] > 50,
             "too few L2 hits under the full miss load");
    // L2 hits must not wait for walks to finish
    sb.check(worst < axi.latency,
             $sformatf("L2 hit under a full miss load answered after %0d cycles", worst));
    $display("mshr_flood: longest L2 hit answer %0d cycles with %0d-cycle memory", worst, axi.latency);
    drain(40000);
  endtask

  // Resets in the middle of traffic
  task automatic test_reset_traffic();
    build_mixed_world(30);
    axi.latency = 20;
    axi.jitter = 30;
    reset_block(5);
    for (int round = 0; round < 3; round++) begin
      start_traffic(100000, 10);
      wait_cycles(200 + $urandom_range(300));
      reset_block(1 + $urandom_range(8));
    end
    start_traffic(100, 10);
    drain(40000);
    sb.check(reset_count == 4, "reset count");
    sb.check(first_cycle_lookups >= 3,
             $sformatf("lookups in the first cycle after only %0d of 3 resets", first_cycle_lookups));
  endtask

  // FENCE TESTS
  task automatic test_fence_basic();
    build_mixed_world(30);
    axi.latency = 20;
    axi.jitter = 20;
    reset_block(5);
    start_traffic(100000, 20);
    for (int i = 0; i < 25; i++) begin
      wait_cycles(20);
      mutate_random_leaf(1, 1000);
    end
    // Wide fences of every kind
    void'(fencers[0].items.try_put(make_fence(FENCE_SFENCE_VMA, 0, 0, 1, 16'h0001, 0, 0)));
    void'(fencers[1].items.try_put(make_fence(FENCE_HFENCE_VVMA, 0, 0, 0, 0, 1, 14'h005)));
    void'(fencers[2].items.try_put(make_fence(FENCE_HFENCE_GVMA, 0, 0, 0, 0, 1, 14'h006)));
    void'(fencers[3].items.try_put(make_fence(FENCE_HFENCE_GVMA, 0, 0, 0, 0, 0, 0)));
    void'(fencers[4].items.try_put(make_fence(FENCE_SFENCE_VMA, 0, 0, 0, 0, 0, 0)));
    wait_fences(2000);
    foreach (agents[p]) agents[p].budget = 0;
    drain(40000);
  endtask

  task automatic test_fence_global();
    ctx_t ctx;
    bit [55:0] global_pte;
    bit [55:0] local_pte;
    scope_t global_scope;
    scope_t local_scope;
    ctx = world.new_ctx(0, MODE_SV39, 16'h0071, null);
    global_pte = world.map_leaf(ctx, null, 64'h0000_0000_0100_0000, 0,
                                make_pte(44'h00_0400_0001, PTE_LEAF_ALL | PTE_G));
    global_scope = world.leaves[world.leaves.size() - 1].scope;
    local_pte = world.map_leaf(ctx, null, 64'h0000_0000_0100_1000, 0,
                               make_pte(44'h00_0400_0002, PTE_LEAF_ALL));
    local_scope = world.leaves[world.leaves.size() - 1].scope;
    traffic.add(ctx, 64'h0000_0000_0100_0000, 0);
    traffic.add(ctx, 64'h0000_0000_0100_1000, 0);
    reset_block(5);
    start_traffic(100000, 80);
    wait_cycles(200);
    for (int i = 0; i < 6; i++) begin
      mem.write(global_pte, make_pte(44'h00_0400_0100 + 44'(i), PTE_LEAF_ALL | PTE_G), global_scope);
      mem.write(local_pte, make_pte(44'h00_0400_0200 + 44'(i), PTE_LEAF_ALL), local_scope);
      // An ASID fence leaves the global page alone, a fence of all ASIDs covers it
      void'(fencers[i % NUM_CORES].items.try_put(make_fence(FENCE_SFENCE_VMA, 0, 0, 1, 16'h0071, 0, 0)));
      wait_fences(1500);
      wait_cycles(100);
      void'(fencers[(i + 1) % NUM_CORES].items.try_put(make_fence(FENCE_SFENCE_VMA, 0, 0, 0, 0, 0, 0)));
      wait_fences(1500);
      wait_cycles(100);
    end
    foreach (agents[p]) agents[p].budget = 0;
    drain(20000);
  endtask

  // A guest superpage over host 4 KiB pages changed and fenced at one address
  task automatic test_fence_guest_superpage();
    tb_vm vm;
    ctx_t guest;
    bit [55:0] leaf_addr;
    scope_t scope;
    vm = world.new_vm(MODE_SV48, 14'h051);
    guest = world.new_ctx(1, MODE_SV48, 16'h0081, vm);
    leaf_addr = world.map_leaf(guest, vm, 64'h0000_0000_0060_0000, 1,
                               make_pte(44'h00_0002_0000, PTE_LEAF_ALL));
    scope = world.leaves[world.leaves.size() - 1].scope;
    for (int i = 0; i < 1024; i++)
      void'(world.map_g(vm, 56'h0000_2000_0000 + 56'(i) * 4096, 0,
                        make_pte(44'h00_0500_0000 + 44'(i), PTE_LEAF_ALL)));
    traffic.add(guest, 64'h0000_0000_0060_0000, 1);
    traffic.spread_pages = 512;
    axi.latency = 80;
    reset_block(5);
    start_traffic(100000, 10);
    for (int round = 0; round < 10; round++) begin
      wait_cycles(200);
      mem.write(leaf_addr, make_pte(round % 2 ? 44'h00_0002_0000 : 44'h00_0002_0200, PTE_LEAF_ALL),
                scope);
      void'(fencers[round % NUM_CORES].items.try_put(
          make_fence(FENCE_HFENCE_VVMA, 1, 64'h0000_0000_0060_0000 + 64'($urandom_range(511)) * 4096,
                     1, 16'h0081, 1, 14'h051)));
      wait_fences(1500);
    end
    foreach (agents[p]) agents[p].budget = 0;
    drain(20000);
  endtask

  // A guest page-table page moved in the G stage while walks use it
  task automatic test_fence_gvma_table();
    tb_vm vm;
    ctx_t guest;
    bit [55:0] table_gpa;
    bit [55:0] g_leaf;
    scope_t scope;
    vm = world.new_vm(MODE_SV39, 14'h061);
    guest = world.new_ctx(1, MODE_SV39, 16'h0091, vm);
    table_gpa = 56'h0000_3000_0000;
    mem.poke((56'(guest.s1_root) << 12) + GUEST_POOL_OFFSET + 8 * 1, make_pte(44'h00_0003_1000, PTE_V));
    mem.poke(56'h0004_3100_0000 + 8 * 0, make_pte(44'(table_gpa >> 12), PTE_V));
    void'(world.map_g(vm, 56'h0000_3100_0000, 0, make_pte(44'h00_0043_1000, PTE_LEAF_ALL)));
    g_leaf = world.map_g(vm, table_gpa, 0, make_pte(44'h00_0050_0000, PTE_LEAF_ALL));
    scope = world.leaves[world.leaves.size() - 1].scope;
    // Two copies of the leaf table, with different frames
    for (int i = 0; i < 512; i++) begin
      mem.poke(56'h0000_5000_0000 + 56'(i) * 8, make_pte(44'h00_0001_0000 + 44'(i), PTE_LEAF_ALL));
      mem.poke(56'h0000_5000_1000 + 56'(i) * 8, make_pte(44'h00_0001_1000 + 44'(i), PTE_LEAF_ALL));
    end
    void'(world.map_g(vm, 56'h0000_1000_0000, 2, make_pte(44'h00_0800_0000, PTE_LEAF_ALL)));
    traffic.add(guest, 64'h0000_0000_4000_0000, 1);
    traffic.spread_pages = 512;
    axi.latency = 80;
    reset_block(5);
    start_traffic(100000, 10);
    for (int round = 0; round < 10; round++) begin
      wait_cycles(200);
      mem.write(g_leaf, make_pte(round % 2 ? 44'h00_0050_0000 : 44'h00_0050_0001, PTE_LEAF_ALL), scope);
      void'(fencers[round % NUM_CORES].items.try_put(
          make_fence(FENCE_HFENCE_GVMA, 1, 64'(table_gpa), 0, 0, 1, 14'h061)));
      wait_fences(1500);
    end
    foreach (agents[p]) agents[p].budget = 0;
    drain(20000);
  endtask

  // A VS-stage table line holding non-leaf, leaf and invalid PTEs
  task automatic test_fence_walk_cache_line();
    tb_vm vm;
    ctx_t guest;
    bit [63:0] base;
    bit [55:0] leaf_slot;
    bit [55:0] invalid_slot;
    scope_t leaf_scope;
    scope_t invalid_scope;
    vm = world.new_vm(MODE_SV39, 14'h071);
    guest = world.new_ctx(1, MODE_SV39, 16'h00B1, vm);
    base = 64'h0000_0000_0100_0000;  // level-1 index 8, the start of a line
    for (int entry = 0; entry < 8; entry++) begin
      bit [63:0] region;
      region = base + 64'(entry) * 64'h20_0000;
      if (entry == 2) begin
        leaf_slot = world.map_leaf(guest, vm, region, 1, make_pte(44'h00_0001_0200, PTE_LEAF_ALL));
        leaf_scope = world.leaves[world.leaves.size() - 1].scope;
        traffic.add(guest, region, 1);
      end else if (entry == 3) begin
        invalid_slot = vm.guest_tables.slot(56'(guest.s1_root) << 12, MODE_SV39, region, 1);
        invalid_scope = leaf_scope;
        invalid_scope.base = region;
        traffic.add(guest, region, 1);
      end else begin
        for (int page = 0; page < 4; page++) begin
          void'(world.map_leaf(guest, vm, region + 64'(page) * 4096, 0,
                               make_pte(44'h00_0001_0000 + 44'(entry * 16 + page), PTE_LEAF_ALL)));
          traffic.add(guest, region + 64'(page) * 4096, 0);
        end
      end
    end
    void'(world.map_g(vm, 56'h0, 2, make_pte(44'h00_0040_0000, PTE_LEAF_ALL)));
    traffic.spread_pages = 8;
    axi.latency = 30;
    reset_block(5);
    start_traffic(100000, 20);
    for (int round = 0; round < 10; round++) begin
      wait_cycles(200);
      mem.write(leaf_slot, make_pte(44'h00_0001_0400 + 44'(round) * 512, PTE_LEAF_ALL), leaf_scope);
      mem.write(invalid_slot, round % 2 ? 64'd0 : make_pte(44'h00_0001_0600, PTE_LEAF_ALL),
                invalid_scope);
      void'(fencers[round % NUM_CORES].items.try_put(
          make_fence(FENCE_HFENCE_VVMA, 1, leaf_scope.base + 64'h3000, 1, 16'h00B1, 1, 14'h071)));
      void'(fencers[(round + 1) % NUM_CORES].items.try_put(
          make_fence(FENCE_HFENCE_VVMA, 1, invalid_scope.base + 64'h5000, 0, 0, 1, 14'h071)));
      wait_fences(1500);
    end
    foreach (agents[p]) agents[p].budget = 0;
    drain(20000);
  endtask

  // One port's walks finishing together in two banks while sweeps run
  task automatic test_fence_sweep_answers();
    ctx_t ctx;
    ctx_t other;
    bit [63:0] base;
    base = 64'h0000_0000_3000_0000;
    ctx = flat_world(512, base);
    other = world.new_ctx(0, MODE_SV39, 16'h0062, null);
    axi.latency = 40;
    axi.jitter = 0;
    axi.out_of_order = 0;
    reset_block(5);
    for (int round = 0; round < 8; round++) begin
      void'(fencers[round % NUM_CORES].items.try_put(make_fence(FENCE_SFENCE_VMA, 0, 0, 1, 16'h0062, 0, 0)));
      for (int pair = 0; pair < 8; pair++) begin
        int page;
        page = round * 64 + pair * 8;
        @(negedge clk);
        for (int p = 0; p < NUM_PORTS; p += 5) begin
          send(p, make_req(ctx, base + 64'(page) * 4096, p % 2 ? ACCESS_FETCH : ACCESS_LOAD));
          send(p, make_req(ctx, base + 64'(page + 1) * 4096, p % 2 ? ACCESS_FETCH : ACCESS_LOAD));
        end
        wait_cycles(30);
      end
      wait_fences(1500);
    end
    drain(20000);
  endtask

  // Reset while an outgoing cross-cluster request waits for the far end
  task automatic test_xc_reset();
    build_mixed_world(10);
    xc_enable = 1'b1;
    reset_block(5);
    wait_fences(1000);
    for (int round = 0; round < 4; round++) begin
      void'(fencers[round].items.try_put(make_fence(FENCE_SFENCE_VMA, 0, 0, 0, 0, 0, 0)));
      wait_cycles(6 + round);
      reset_block(2);
      wait_fences(1000);
    end
    sb.check(far.resyncs_seen >= 1, "no resync request seen");
    // Fences from the far end too
    void'(far.to_send.try_put(make_fence(FENCE_HFENCE_GVMA, 0, 0, 0, 0, 1, 14'h005)));
    void'(far.to_send.try_put(make_fence(FENCE_SFENCE_VMA, 1, 64'h1000, 0, 0, 0, 0)));
    wait_fences(1000);
  endtask

  // A leaf changed and fenced right after the walk has read it, before its fill
  task automatic test_fence_walk_race();
    tb_vm vm;
    ctx_t host;
    ctx_t guest;
    bit [63:0] base;
    vm = world.new_vm(MODE_SV48, 14'h0A1);
    host = world.new_ctx(0, MODE_SV39, 16'h00D1, null);
    guest = world.new_ctx(1, MODE_SV39, 16'h00D2, vm);
    base = 64'h0000_0000_5000_0000;
    void'(world.map_g(vm, 56'h0, 2, make_pte(44'h00_0090_0000, PTE_LEAF_ALL)));
    for (int i = 0; i < 64; i++) begin
      void'(world.map_leaf(host, null, base + 64'(i) * 4096, 0,
                           make_pte(44'h00_0500_0000 + 44'(i), PTE_LEAF_ALL)));
      void'(world.map_leaf(guest, vm, base + 64'(i) * 4096, 0,
                           make_pte(44'h00_0001_0000 + 44'(i), PTE_LEAF_ALL)));
    end
    axi.latency = 30;
    axi.jitter = 0;
    reset_block(5);
    for (int round = 0; round < 48; round++) begin
      leaf_rec_t leaf;
      ctx_t ctx;
      bit [63:0] page;
      int waited;
      int delay;
      page = base + 64'(round) * 4096;
      ctx = round % 2 ? guest : host;
      leaf = world.leaves[1 + 2 * round + round % 2];
      delay = round % 8;
      axi.delivered.delete();
      send(2 * (round % NUM_CORES), make_req(ctx, page + 64'h10, ACCESS_LOAD));
      waited = 0;
      while (!axi.delivered.exists(leaf.addr[55:3]) && waited < 2000) begin
        @(negedge clk);
        waited++;
      end
      sb.check(axi.delivered.exists(leaf.addr[55:3]),
               $sformatf("round %0d: leaf at %h never read", round, leaf.addr));
      wait_cycles(delay);
      mem.write(leaf.addr, mutate(mem.read(leaf.addr)) | PTE_V, leaf.scope);
      void'(fencers[round % NUM_CORES].items.try_put(covering_fence(leaf, round % 3 != 0)));
      wait_fences(1000);
      touch(ctx, page);
      drain(5000);
    end
  endtask

  // Resets while fences from the cores and the far end are in flight
  task automatic test_reset_fences();
    build_mixed_world(20);
    xc_enable = 1'b1;
    axi.latency = 20;
    reset_block(5);
    for (int round = 0; round < 4; round++) begin
      start_traffic(100000, 30);
      for (int c = 0; c < NUM_CORES; c += 2)
        void'(fencers[c].items.try_put(make_fence(fence_e'((c / 2) % 3), 0, 0, 0, 0, c != 0, 14'h005)));
      void'(far.to_send.try_put(make_fence(FENCE_HFENCE_GVMA, 0, 0, 0, 0, 1, 14'h006)));
      wait_cycles(5 + $urandom_range(40));
      reset_block(1 + $urandom_range(4));
      wait_fences(3000);
    end
    foreach (fencers[c])
      sb.check(fencers[c].completed == (c % 2 ? 0 : 4),
               $sformatf("core %0d completed %0d fences", c, fencers[c].completed));
    sb.check(far.incoming_done == 4, $sformatf("%0d of 4 incoming fences acknowledged", far.incoming_done));
    foreach (agents[p]) agents[p].budget = 0;
    drain(20000);
  endtask

  // Every core fences at once, with the far end sending too
  task automatic test_fence_all_cores();
    build_mixed_world(20);
    xc_enable = 1'b1;
    reset_block(5);
    start_traffic(100000, 20);
    for (int round = 0; round < 2; round++) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        fence_e kind;
        kind = fence_e'(c % 3);
        void'(fencers[c].items.try_put(make_fence(kind, c % 2, 64'(c) << 12, c % 4 == 1,
                                                  16'(c), kind != FENCE_SFENCE_VMA, 14'h005)));
      end
      void'(far.to_send.try_put(make_fence(FENCE_HFENCE_VVMA, 0, 0, 0, 0, 1, 14'h006)));
      wait_fences(3000);
    end
    foreach (fencers[c])
      sb.check(fencers[c].completed == 2, $sformatf("core %0d completed %0d fences of 2", c,
                                                     fencers[c].completed));
    foreach (agents[p]) agents[p].budget = 0;
    drain(20000);
  endtask

  // PROTOCOL MODEL COUNTEREXAMPLES
  // Wait at negedges until the cycle count reaches a value
  task automatic wait_until_cycle(longint unsigned target);
    while (cycle < target) @(negedge clk);
  endtask

  localparam int FAR_RESYNCS = 0;
  localparam int FAR_FENCES = 1;
  localparam int FAR_LAUNCHED = 2;

  function automatic int far_count(int kind);
    case (kind)
      FAR_RESYNCS: return far.resyncs_seen;
      FAR_FENCES: return far.fences_seen;
      default: return far.acks_launched;
    endcase
  endfunction

  task automatic wait_far_count(int kind, int target, int limit, string what);
    int waited;
    waited = 0;
    while (far_count(kind) < target && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    sb.check(far_count(kind) >= target,
             $sformatf("cycle %0d: %s not seen within %0d cycles", cycle, what, limit));
  endtask

  // The far end alone in reset, from this negedge on
  task automatic reset_far(int cycles);
    far_rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    far_rst_n = 1'b1;
  endtask

  // A fence raised right after reset_block is first valid in the first cycle
  // after the reset
  function automatic void check_first_cycle_fence(int core);
    sb.check(fencers[core].issue_cycle == last_reset_cycle + 2,
             $sformatf("core %0d fence raised in cycle %0d, reset ended in cycle %0d", core,
                       fencers[core].issue_cycle, last_reset_cycle));
  endfunction

  // Fences of both cores in one round of the acknowledge tests. A fence
  // without address sweeps the banks for longer than the far end takes, which
  // would hide an early acknowledge, so every other round fences one address.
  function automatic fence_t xc_test_fence(int round, int core);
    return make_fence(FENCE_HFENCE_VVMA, 1'(round % 2), 64'h0000_0000_0040_0000 + 64'(round) * 4096, 0, 0, 1,
                      14'h100 + 14'(2 * round + core));
  endfunction

  // A held acknowledge with toggle 0 that arrives after a near reset
  task automatic test_xc_stale_ack_toggle();
    int release_after[8];
    release_after = '{0, 1, 2, 3, 5, 8, 13, 24};
    xc_enable = 1'b1;
    reset_block(5);
    wait_fences(1000);
    for (int round = 0; round < 16; round++) begin
      fence_t stale;
      fence_t fresh;
      int fences;
      int done_before[2];
      stale = xc_test_fence(round, 1);
      fresh = xc_test_fence(round, 0);
      done_before[0] = fencers[0].completed;
      done_before[1] = fencers[1].completed;

      // One more fence if needed, so that core 1's request carries toggle 0
      if (far.last_toggle == 1'b0) begin
        void'(fencers[2].items.try_put(make_fence(FENCE_SFENCE_VMA, 0, 0, 0, 0, 0, 0)));
        wait_fences(1000);
      end

      // Core 1's request is taken and its acknowledge held
      far.hold = 1'b1;
      fences = far.fences_seen;
      void'(fencers[1].items.try_put(stale));
      wait_far_count(FAR_FENCES, fences + 1, 500, "core 1 request");
      sb.check(far.taken.size() == 1 && !far.taken[0].request.resync && !far.taken[0].request.toggle,
               $sformatf("round %0d: core 1 request not held with toggle 0", round));

      // Near reset, core 0 fences in the first cycle after it, then the old acknowledge goes
      wait_cycles(round % 3);
      reset_block(2);
      void'(fencers[0].items.try_put(fresh));
      wait_until_cycle(last_reset_cycle + longint'(release_after[round / 2]));
      far.hold = 1'b0;
      wait_fences(2000);
      check_first_cycle_fence(0);
      sb.check(fencers[0].completed == done_before[0] + 1 && fencers[1].completed == done_before[1] + 1,
               $sformatf("round %0d: cores 0 and 1 completed %0d and %0d fences", round,
                         fencers[0].completed - done_before[0], fencers[1].completed - done_before[1]));
      $display("xc_stale_ack_toggle round %0d: old acknowledge in cycle %0d after reset, resync taken in cycle %0d",
               round, release_after[round / 2] + 2, far.resync_cycle - last_reset_cycle);
    end
  endtask

  // Acknowledges duplicated by a far-end reset, then lost in a near reset
  localparam int XC_LINK = 6;   // acknowledge link between the clusters
  localparam int XC_PULSE = 8;  // near reset, longer than the link

  task automatic test_xc_duplicate_ack();
    int link;
    int pulse;
    int gaps[$];
    int delays[$];
    link = XC_LINK;
    pulse = XC_PULSE;
    // A link as long as the pulse breaks the specification's rule, for a probe of the check
    void'($value$plusargs("xc_link=%d", link));
    void'($value$plusargs("xc_pulse=%d", pulse));
    xc_enable = 1'b1;
    far.ack_delay = 1;
    far.link_delay = link;

    // Cycles between the two held acknowledges, and from the second to the near reset
    for (int gap = 0; gap <= link - 2; gap++)
      for (int delay = 0; gap + delay <= link - 2; delay++)
        for (int kind = 0; kind < 2; kind++) begin
          gaps.push_back(gap);
          delays.push_back(delay);
        end
    foreach (gaps[round]) begin
      fence_t first;
      fence_t second;
      int resyncs;
      int fences;
      int launched;
      int lost;
      int done_before[2];
      first = xc_test_fence(round, 0);
      second = xc_test_fence(round, 1);
      done_before[0] = fencers[0].completed;
      done_before[1] = fencers[1].completed;

      // Block reset, with core 0 waiting behind the resync
      void'(fencers[0].items.try_put(first));
      resyncs = far.resyncs_seen;
      launched = far.acks_launched;
      reset_block(pulse);
      wait_far_count(FAR_RESYNCS, resyncs + 1, 100, "resync request");
      wait_far_count(FAR_LAUNCHED, launched + 1, 100, "resync acknowledge");

      // Far-end reset while the resync is still held, so it is taken again
      reset_far(1);
      far.hold = 1'b1;
      wait_far_count(FAR_RESYNCS, resyncs + 2, 4, "resync taken again after the far-end reset");

      // The first acknowledge lets core 0's request out, and both acknowledges go together
      fences = far.fences_seen;
      wait_far_count(FAR_FENCES, fences + 1, 200, "core 0 request");
      sb.check(far.last_toggle == 1'b1,
               $sformatf("round %0d: first fence after the resync has toggle 0", round));
      launched = far.acks_launched;
      far.hold = 1'b0;
      wait_far_count(FAR_LAUNCHED, launched + 1, 10, "duplicate acknowledge");
      if (gaps[round] != 0) begin
        far.hold = 1'b1;
        wait_cycles(gaps[round]);
        far.hold = 1'b0;
      end
      wait_far_count(FAR_LAUNCHED, launched + 2, 10, "fence acknowledge");

      // Near reset with both in the link, and core 1 fences in the first cycle after it
      wait_cycles(delays[round]);
      sb.check(far.link.size() == 2,
               $sformatf("round %0d: %0d acknowledges in the link at the near reset", round, far.link.size()));
      lost = far.acks_in_reset;
      reset_block(pulse);
      void'(fencers[1].items.try_put(second));
      wait_fences(2000);
      check_first_cycle_fence(1);
      sb.check(far.acks_in_reset - lost == 2,
               $sformatf("round %0d: %0d of 2 old acknowledges arrived in the near reset", round,
                         far.acks_in_reset - lost));
      sb.check(fencers[0].completed == done_before[0] + 1 && fencers[1].completed == done_before[1] + 1,
               $sformatf("round %0d: cores 0 and 1 completed %0d and %0d fences", round,
                         fencers[0].completed - done_before[0], fencers[1].completed - done_before[1]));
    end
    $display("xc_duplicate_ack: link %0d cycles, reset pulse %0d cycles, %0d acknowledges lost in reset",
             link, pulse, far.acks_in_reset);
  endtask

  // A cold walk under a loop of address fences on other pages of its 2 MiB
  // region. Rounds of each kind:
  //   0: core 1 raises a new fence as soon as the previous one is done
  //   1: as 0, but no fence is raised after the walk's leaf has been read
  //   2: cores 1 and 2 both keep fencing
  localparam int WALK_FENCE_BOUND = 2000;  // cycles from acceptance to answer
  localparam int WALK_FENCE_KINDS = 3;
  localparam int WALK_FENCE_ROUNDS = 6;    // of each kind

  task automatic test_walk_fence_loop();
    tb_vm vm;
    ctx_t guest;
    bit [63:0] pages[WALK_FENCE_KINDS * WALK_FENCE_ROUNDS];
    vm = world.new_vm(MODE_BARE, 14'h111);
    guest = world.new_ctx(1, MODE_SV39, 16'h0111, vm);
    // Each page under its own root line, so every walk reads three PTEs from memory
    foreach (pages[r]) begin
      pages[r] = (64'(8 * r + 1) << 30) | (64'($urandom_range(511)) << 21) |
                 (64'($urandom_range(511)) << 12);
      void'(world.map_leaf(guest, vm, pages[r], 0,
                           make_pte(44'h00_0200_0000 + 44'(r * 4096) + 44'($urandom_range(4095)),
                                    PTE_LEAF_ALL)));
    end
    axi.latency = 100;
    axi.jitter = 0;
    no_answer_cycles = 2 * WALK_FENCE_BOUND;
    reset_block(5);
    foreach (pages[r]) begin
      int kind;
      int reads_before;
      int finished_before;
      int fences_before;
      int waited;
      int index;
      longint unsigned accepted;
      kind = r / WALK_FENCE_ROUNDS;
      reads_before = axi.ar_count;
      finished_before = axi.finished.size();
      fences_before = fencers[1].done_cycles.size();
      index = int'(pages[r][20:12]);
      send(0, make_req(guest, pages[r] + 64'($urandom_range(4095)), ACCESS_LOAD));
      accepted = cycle + 2;

      // Fence other pages until the walk is answered or the bound has passed
      waited = 0;
      while (!all_idle() && waited < WALK_FENCE_BOUND) begin
        bit leaf_read;
        leaf_read = axi.finished.size() - finished_before >= 3;
        for (int core = 1; core <= (kind == 2 ? 2 : 1); core++) begin
          if (fencers[core].idle() && !(kind == 1 && leaf_read)) begin
            int other;
            other = (index + 1 + int'($urandom_range(510))) % 512;
            void'(fencers[core].items.try_put(make_fence(FENCE_HFENCE_VVMA, 1,
                                                         (pages[r] & ~64'h1F_FFFF) | (64'(other) << 12),
                                                         1'(r % 2), 16'h0111, 1, 14'h111)));
          end
        end
        @(negedge clk);
        waited++;
      end
      sb.check(all_idle(), $sformatf("round %0d: walk not answered within %0d cycles under the fence loop, %0d reads",
                                     r, WALK_FENCE_BOUND, axi.ar_count - reads_before));
      wait_fences(1000);
      drain(WALK_FENCE_BOUND);
      sb.check(axi.ar_count - reads_before == 3,
               $sformatf("round %0d: walk made %0d reads, expected 3", r, axi.ar_count - reads_before));

      // Fences that were raised and done inside each read
      for (int i = finished_before; i < axi.finished.size() && i < finished_before + 3; i++) begin
        int within_read;
        within_read = 0;
        for (int f = fences_before; f < fencers[1].done_cycles.size(); f++) begin
          longint unsigned done;
          longint unsigned raised;
          done = fencers[1].done_cycles[f];
          raised = done - fencers[1].latencies[f];
          if (raised >= axi.finished[i].issue_cycle && done <= axi.finished[i].done_cycle) within_read++;
        end
        sb.check(within_read > 0, $sformatf("round %0d: no fence inside the read of %h", r, axi.finished[i].addr));
      end
      $display("walk_fence_loop round %0d (kind %0d): answered %0d cycles after acceptance, %0d reads, %0d fences from core 1",
               r, kind, int'(last_accept[0] + last_latency[0]) - int'(accepted), axi.ar_count - reads_before,
               fencers[1].done_cycles.size() - fences_before);
    end
  endtask

  // A guest 2 MiB page over host 4 KiB pages, so every entry of it is splintered
  localparam bit [63:0] SPLINTER_VA = 64'h0000_0000_0060_0000;
  localparam bit [55:0] SPLINTER_GPA = 56'h0000_2000_0000;
  tb_vm      splinter_vm;
  ctx_t      splinter_ctx;
  bit [55:0] splinter_leaf;
  scope_t    splinter_scope;
  bit [55:0] splinter_g_leaf[2][512];
  int        splinter_half;

  function automatic void splinter_world(bit [VMID_W-1:0] vmid, bit [ASID_W-1:0] asid);
    splinter_vm = world.new_vm(MODE_SV39, vmid);
    splinter_ctx = world.new_ctx(1, MODE_SV39, asid, splinter_vm);
    splinter_leaf = world.map_leaf(splinter_ctx, splinter_vm, SPLINTER_VA, 1,
                                   make_pte(44'(SPLINTER_GPA >> 12), PTE_LEAF_ALL));
    splinter_scope = world.leaves[world.leaves.size() - 1].scope;
    splinter_half = 0;
    for (int half = 0; half < 2; half++)
      for (int i = 0; i < 512; i++)
        splinter_g_leaf[half][i] = world.map_g(splinter_vm, SPLINTER_GPA + 56'(half) * 56'h20_0000 + 56'(i) * 4096,
                                               0, make_pte(44'h00_0500_0000 + 44'(half * 512 + i), PTE_LEAF_ALL));
  endfunction

  // Move the guest leaf to the other guest physical 2 MiB page
  function automatic void splinter_move();
    splinter_half = 1 - splinter_half;
    mem.write(splinter_leaf, make_pte(44'((SPLINTER_GPA + 56'(splinter_half) * 56'h20_0000) >> 12), PTE_LEAF_ALL),
              splinter_scope);
  endfunction

  function automatic fence_t splinter_fence();
    return make_fence(FENCE_HFENCE_VVMA, 0, 0, 0, 0, 1, splinter_ctx.vmid);
  endfunction

  localparam int FILL_FIRST_OFFSET = -8;
  localparam int FILL_OFFSETS = 36;

  task automatic test_fill_broadcast_cycle();
    int outcome[2];
    splinter_world(14'h121, 16'h0121);
    axi.latency = 20;
    axi.jitter = 0;
    reset_block(5);
    outcome = '{0, 0};
    for (int round = 0; round < FILL_OFFSETS; round++) begin
      int offset;
      int piece;
      int core;
      int waited;
      int rewalk;
      bit [63:0] vaddr;
      bit [52:0] g_word;
      longint unsigned last_read;
      longint unsigned answered;
      offset = FILL_FIRST_OFFSET + round;
      piece = (8 * round + 3) % 512;
      core = round % NUM_CORES;
      vaddr = SPLINTER_VA + 64'(piece) * 4096;
      g_word = splinter_g_leaf[splinter_half][piece][55:3];
      axi.issued.delete();
      axi.delivered.delete();
      send(0, make_req(splinter_ctx, vaddr + 64'h18, ACCESS_LOAD));

      // The G-stage leaf of the data page is the walk's last read, after the guest leaf
      waited = 0;
      while (!axi.issued.exists(g_word) && waited < 2000) begin
        @(negedge clk);
        waited++;
      end
      if (!axi.issued.exists(g_word)) begin
        sb.fail($sformatf("round %0d: the walk never read the G-stage leaf %h", round, {g_word, 3'b000}));
        drain(5000);
        continue;
      end
      splinter_move();

      // The fence is first valid offset cycles after the last read answer
      wait_until_cycle(axi.issued[g_word] + longint'(axi.latency) + longint'(offset) - 2);
      void'(fencers[core].items.try_put(splinter_fence()));
      wait_fences(1000);
      drain(5000);
      last_read = axi.delivered.exists(g_word) ? axi.delivered[g_word] : 0;
      answered = last_accept[0] + last_latency[0];
      rewalk = 0;
      foreach (axi.finished[i])
        if (axi.finished[i].issue_cycle > last_read && axi.finished[i].issue_cycle < answered) rewalk++;
      outcome[rewalk != 0]++;
      $display("fill_broadcast_cycle: fence %0d cycles after the last read answer, lookup answered %0d cycles after it, %0d reads after it",
               int'(fencers[core].issue_cycle) - int'(last_read), int'(answered) - int'(last_read), rewalk);

      // Every port after the fence
      touch(splinter_ctx, vaddr);
      drain(5000);
    end
    sb.check(outcome[0] != 0 && outcome[1] != 0,
             $sformatf("offsets did not span the fill: %0d rounds with a walk again, %0d without",
                       outcome[1], outcome[0]));
  endtask

  localparam int HIT_FIRST_OFFSET = -8;
  localparam int HIT_OFFSETS = 28;

  task automatic test_hit_broadcast_cycle();
    int outcome[2];
    splinter_world(14'h131, 16'h0131);
    axi.latency = 20;
    axi.jitter = 0;
    reset_block(5);
    outcome = '{0, 0};
    for (int round = 0; round < HIT_OFFSETS; round++) begin
      int offset;
      int piece;
      int core;
      bit [63:0] vaddr;
      longint unsigned latency;
      offset = HIT_FIRST_OFFSET + round;
      piece = (8 * round + 5) % 512;
      core = round % NUM_CORES;
      vaddr = SPLINTER_VA + 64'(piece) * 4096;

      // Old mapping in the bank and in port 0's L1 only
      single(0, make_req(splinter_ctx, vaddr + 64'h20, ACCESS_LOAD), latency);
      splinter_move();

      // Port 2 hits in the bank while the fence is broadcast
      @(negedge clk);
      if (offset < 0) begin
        void'(fencers[core].items.try_put(splinter_fence()));
        wait_cycles(-offset);
        send(2, make_req(splinter_ctx, vaddr + 64'h28, ACCESS_LOAD));
      end else begin
        send(2, make_req(splinter_ctx, vaddr + 64'h28, ACCESS_LOAD));
        wait_cycles(offset);
        void'(fencers[core].items.try_put(splinter_fence()));
      end
      wait_fences(1000);
      drain(5000);
      outcome[last_latency[2] > longint'(L2_HIT_CYCLES)]++;
      $display("hit_broadcast_cycle: fence %0d cycles after the lookup, answered after %0d cycles",
               int'(fencers[core].issue_cycle) - int'(last_accept[2]), last_latency[2]);

      // Every port after the fence, port 2 included
      touch(splinter_ctx, vaddr);
      drain(5000);
    end
    sb.check(outcome[0] != 0 && outcome[1] != 0,
             $sformatf("offsets did not span the hit: %0d L2 hits, %0d later answers", outcome[0], outcome[1]));
  endtask

  // CONSTRAINED-RANDOM SCENARIOS
  // One VM for each G-stage mode, with the contexts a scenario draws
  tb_vm            scenario_vms[3];
  bit [ASID_W-1:0] scenario_asids[$];
  bit [VMID_W-1:0] scenario_vmids[$];

  function automatic void build_scenario_world(tb_scenario scenario);
    tb_context_item item;
    item = new();
    scenario_vms[MODE_BARE] = world.new_vm(MODE_BARE, 14'h141);
    scenario_vms[MODE_SV39] = world.new_vm(MODE_SV39, 14'h142);
    scenario_vms[MODE_SV48] = world.new_vm(MODE_SV48, 14'h143);
    foreach (scenario_vms[i]) scenario_vmids.push_back(scenario_vms[i].vmid);
    scenario_asids.push_back(16'h0140);
    for (int i = 0; i < int'(scenario.contexts); i++) begin
      ctx_t ctx;
      tb_vm vm;
      bit [ASID_W-1:0] asid;
      if (!item.randomize()) begin
        sb.fail($sformatf("context %0d of the scenario: randomize failed", i));
        continue;
      end
      vm = item.v ? scenario_vms[item.g_mode] : null;
      asid = item.s1_mode == MODE_BARE ? '0 : 16'h0141 + 16'(i);
      ctx = world.new_ctx(item.v, item.s1_mode, asid, vm);
      world.populate(ctx, vm, int'(item.leaves));
      if (item.s1_mode != MODE_BARE) scenario_asids.push_back(asid);
      $display("scenario context %0d: v %0d, first stage %s, G stage %s, %0d leaves", i, item.v,
               item.s1_mode.name(), item.v ? item.g_mode.name() : "-", item.leaves);
    end
  endfunction

  task automatic apply_mutation(tb_pte_mutation mutation);
    leaf_rec_t leaf;
    bit first_stage;
    mutation.leaf_count = world.leaves.size();
    if (mutation.leaf_count == 0) return;
    if (!mutation.randomize()) begin
      sb.fail("page-table mutation: randomize failed");
      return;
    end
    leaf = world.leaves[mutation.leaf_pick];
    first_stage = leaf.scope.space != SPACE_G;

    // Cache the old translation everywhere first
    if (mutation.warm && first_stage) begin
      touch(leaf.ctx, leaf.scope.base);
      wait_cycles(150);
    end
    mem.write(leaf.addr, mutation.apply(mem.read(leaf.addr)), leaf.scope);
    if (mutation.fenced) begin
      wait_cycles(int'(mutation.settle));
      void'(fencers[mutation.core].items.try_put(covering_fence(leaf, mutation.by_address)));
      wait_fences(3000);
      if (first_stage) touch(leaf.ctx, leaf.scope.base);
    end
  endtask

  // A fence around a recorded leaf, or wider, raised without waiting for it
  function automatic bit draw_fence(tb_fence_item fence);
    leaf_rec_t leaf;
    leaf = world.leaves[$urandom_range(world.leaves.size() - 1)];
    fence.virtual_base = leaf.scope.space == SPACE_G ? 64'h0000_0000_1000_0000 : leaf.scope.base;
    fence.guest_base = leaf.scope.space == SPACE_G ? leaf.scope.base : 64'(GUEST_DATA_GPA);
    fence.pages = leaf.scope.level == 0 ? 1 : 512;
    fence.asids = scenario_asids;
    fence.vmids = scenario_vmids;
    fence.max_gap = 0;
    return fence.randomize();
  endfunction

  // Lookups of one page from several ports at once
  task automatic send_burst(tb_lookup_item item);
    target_t target;
    int first;
    int ports;
    target = traffic.targets[$urandom_range(traffic.targets.size() - 1)];
    first = $urandom_range(NUM_PORTS - 1);
    ports = 2 + $urandom_range(4);
    @(negedge clk);
    for (int i = 0; i < ports; i++) begin
      int port;
      port = (first + 3 * i) % NUM_PORTS;
      item.instruction_port = port % 2;
      item.guest = target.ctx.v;
      if (!item.randomize()) begin
        sb.fail("burst lookup: randomize failed");
        return;
      end
      send(port, item.request(target.ctx, target.vaddr));
    end
  endtask

`include "tb_top_corner_tests.svh"

  // The corner-case steps run only with corners set, so that the draws of
  // the other scenario tests stay as they were.
  task automatic test_random_scenario(bit corners);
    tb_scenario scenario;
    tb_lookup_mix mix;
    tb_phase_item phase;
    tb_pte_mutation mutation;
    tb_fence_item fence;
    tb_lookup_item burst;
    tb_corner_phase corner;
    tb_race_item race;
    tb_global_item global_item;
    tb_burst_item burst_ports;
    int counts[5];  // mutations, fences, far-end fences, bursts, resets
    int phases;
    scenario = new();
    mix = new();
    phase = new();
    mutation = new();
    fence = new();
    burst = new();
    counts = '{0, 0, 0, 0, 0};
    if (!scenario.randomize()) begin
      sb.fail("scenario: randomize failed");
      return;
    end
    // Longer runs take their phase count from the command line
    if ($value$plusargs("phases=%d", phases)) begin
      scenario.phases = phases;
      watchdog_cycles = 40000 * longint'(phases) + 100000;
    end
    scenario.apply(axi);
    build_scenario_world(scenario);
    if (corners) begin
      corner = new();
      race = new();
      global_item = new();
      burst_ports = new();
      build_corner_world();
      enforce_walks();
    end
    xc_enable = scenario.xc_enable;
    $display("scenario: %0d contexts, leaves %0d/%0d/%0d/%0d %% by size, memory %0d+%0d cycles, AR ready %0d %%, R valid %0d %%, cross-cluster %0d, %0d phases",
             scenario.contexts, scenario.percent_4k, scenario.percent_2m, scenario.percent_1g,
             scenario.percent_512g, scenario.memory_latency, scenario.memory_jitter,
             scenario.ar_ready_percent, scenario.r_valid_percent, scenario.xc_enable, scenario.phases);
    reset_block(5);
    for (int number = 0; number < int'(scenario.phases); number++) begin
      int steps;
      phase.xc_enable = xc_enable;
      if (!phase.randomize() || !mix.randomize()) begin
        sb.fail($sformatf("phase %0d: randomize failed", number));
        break;
      end
      mix.apply(traffic);
      start_traffic(int'(mix.lookups_per_port), int'(mix.idle_percent));
      steps = int'(phase.mutations + phase.fences + phase.bursts);
      for (int step = 0; step <= steps; step++) begin
        if (phase.reset && step == int'(phase.reset_step)) begin
          wait_cycles(int'(phase.reset_offset));
          reset_block(int'(phase.reset_cycles));
          counts[4]++;
        end
        if (step == steps) break;
        wait_cycles(int'(phase.gap));
        if (step < int'(phase.mutations)) begin
          apply_mutation(mutation);
          counts[0]++;
        end else if (step < int'(phase.mutations + phase.fences)) begin
          if (!draw_fence(fence)) begin
            sb.fail("fence: randomize failed");
            continue;
          end
          void'(fencers[fence.core].items.try_put(fence.item()));
          counts[1]++;
        end else begin
          send_burst(burst);
          counts[3]++;
        end
      end
      if (corners) corner_steps(corner, race, mutation, global_item, burst_ports, burst);
      for (int i = 0; i < int'(phase.far_fences); i++) begin
        if (!draw_fence(fence)) begin
          sb.fail("far-end fence: randomize failed");
          continue;
        end
        void'(far.to_send.try_put(fence.item()));
        counts[2]++;
      end
      wait_fences(4000);
      drain(60000);
      $display("scenario phase %0d: %0d lookups a port, %0d %% idle, %0d mutations, %0d fences, %0d far-end fences, %0d bursts, reset %0d",
               number, mix.lookups_per_port, mix.idle_percent, phase.mutations, phase.fences,
               phase.far_fences, phase.bursts, phase.reset);
    end
    sb.check(reset_count == counts[4] + 1,
             $sformatf("scenario: %0d block resets seen, %0d drawn", reset_count - 1, counts[4]));
    $display("scenario: %0d mutations, %0d fences, %0d far-end fences, %0d bursts and %0d resets",
             counts[0], counts[1], counts[2], counts[3], counts[4]);
    if (corners) begin
      $display("scenario corners: %0d races with the leaf read, %0d of them answered after the write with the old leaf, %0d bursts accepted together",
               races_seen, races_old, bursts_together);
      sb.check(races_seen != 0, "scenario corners: no race saw its walk read the leaf");
      sb.check(bursts_together != 0, "scenario corners: no burst was accepted in one cycle");
      $display("scenario corners: %0d bursts of two cores in one cycle followed, %0d of them walked, %0d by one walk for both cores",
               bursts_two_cores, walk_monitor().watched_walks, walk_monitor().watched_shared);
      sb.check(walk_monitor().watched_shared != 0,
               "scenario corners: no burst of two cores in one cycle was seen sharing one walk");
      check_walks(test_name, 1);
    end
  endtask

  // An access fault on the final G-stage read, for every access type, then a
  // G-stage fence by address for every VMID
  task automatic test_access_fault_final();
    tb_vm vm;
    ctx_t guest;
    bit [55:0] g_leaf[4];
    scope_t scope[4];
    longint unsigned latency;
    vm = world.new_vm(MODE_SV39, 14'h151);
    guest = world.new_ctx(1, MODE_SV48, 16'h0151, vm);
    for (int i = 0; i < 4; i++) begin
      bit [63:0] page;
      bit [55:0] gpa;
      page = 64'h0000_0000_7000_0000 + 64'(i) * 64'h20_0000;
      gpa = 56'h0000_2400_0000 + 56'(i) * 56'h20_0000;
      void'(world.map_leaf(guest, vm, page, 0, make_pte(44'(gpa >> 12), PTE_LEAF_ALL)));
      g_leaf[i] = world.map_g(vm, gpa, 0, make_pte(44'h00_0710_0000 + 44'(i), PTE_LEAF_ALL));
      scope[i] = world.leaves[world.leaves.size() - 1].scope;
      mem.line_resp[g_leaf[i][55:6]] = i % 2 ? RESP_DECERR : RESP_SLVERR;
    end
    axi.latency = 20;
    axi.jitter = 0;
    reset_block(5);

    // Every access type and HLVX, as U and as S with SUM
    for (int round = 0; round < 2; round++)
      for (int i = 0; i < 4; i++) begin
        bit [63:0] page;
        lookup_req_t request;
        page = 64'h0000_0000_7000_0000 + 64'(i) * 64'h20_0000;
        request = make_req(guest, page + 64'h48, ACCESS_LOAD, 1'(round));
        request.sum = 1'(round);
        for (int access = 0; access < 3; access++) begin
          request.access = access_e'(access);
          single(2 * ((i + access) % NUM_CORES), request, latency);
        end
        request.access = ACCESS_LOAD;
        request.hlvx = 1'b1;
        single(2 * ((i + 3) % NUM_CORES), request, latency);
        request.hlvx = 1'b0;
        request.access = ACCESS_FETCH;
        request.sum = 1'b0;
        request.priv_s = 1'b0;
        single(2 * (i % NUM_CORES) + 1, request, latency);
      end

    // Memory answers again, then each G-stage leaf moves under a fence that names no VMID
    mem.line_resp.delete();
    for (int i = 0; i < 4; i++) begin
      bit [63:0] page;
      page = 64'h0000_0000_7000_0000 + 64'(i) * 64'h20_0000;
      touch(guest, page);
      drain(5000);
      mem.write(g_leaf[i], make_pte(44'h00_0720_0000 + 44'(i), PTE_LEAF_ALL), scope[i]);
      void'(fencers[i].items.try_put(make_fence(FENCE_HFENCE_GVMA, 1, scope[i].base, 0, 0, 0, 0)));
      wait_fences(1000);
      touch(guest, page);
      drain(5000);
    end
  endtask

  // A guest 512 GiB page over host 2 MiB pages
  task automatic test_guest_512g_host_2m();
    tb_vm vm;
    ctx_t guest;
    bit [63:0] base;
    longint unsigned latency;
    base = 64'h0000_0080_0000_0000;
    vm = world.new_vm(MODE_SV48, 14'h161);
    guest = world.new_ctx(1, MODE_SV48, 16'h0161, vm);
    void'(world.map_leaf(guest, vm, base, 3, make_pte(44'd0, PTE_LEAF_ALL)));
    for (int i = 0; i < 4; i++)
      void'(world.map_g(vm, 56'(i) * 56'h20_0000, 1,
                        make_pte(44'h00_0730_0000 + 44'(i) * 512, i == 3 ? PTE_LEAF_ALL & ~PTE_W : PTE_LEAF_ALL)));
    axi.latency = 20;
    axi.jitter = 0;
    reset_block(5);
    for (int i = 0; i < 4; i++)
      for (int access = 0; access < 4; access++) begin
        lookup_req_t request;
        model_rsp_t expected;
        request = make_req(guest, base + 64'(i) * 64'h20_0000 + 64'($urandom_range(511)) * 4096 + 64'h18,
                           access_e'(access));
        expected = sb.model.translate(request);
        sb.check(expected.s1_level == 3 && expected.g_level == 1,
                 $sformatf("lookup %0d: the model walks to levels %0d and %0d, not 3 and 1", i,
                           expected.s1_level, expected.g_level));
        single(2 * i + (access == ACCESS_FETCH), request, latency);
      end
  endtask

  // MEASUREMENTS
  // A figure of the Targets table fails the test when it misses its target
  function automatic void report_figure(string name, string value, string target, bit met);
    $display("FIGURE %s %s %s make test", name, value, target);
    sb.check(met, $sformatf("%s is %s, which misses the target of %s", name, value, target));
  endfunction

  task automatic test_measure_l2_latency();
    ctx_t ctx;
    bit [63:0] base;
    int worst;
    int worst_fill;
    int fills;
    base = 64'h0000_0000_2000_0000;
    ctx = flat_world(64, base);
    axi.latency = 10;
    axi.jitter = 0;
    reset_block(5);
    worst = 0;
    worst_fill = 0;
    fills = 0;
    for (int i = 0; i < 64; i++) begin
      longint unsigned latency;
      single(0, make_req(ctx, base + 64'(i) * 4096, ACCESS_LOAD), latency);

      // The same page from another core hits in the L2
      misses.open_window();
      single(2 + 2 * (i % 7), make_req(ctx, base + 64'(i) * 4096, ACCESS_LOAD), latency);
      misses.close_window(cycle, GRANT_BOUND);
      if (int'(latency) > worst) worst = int'(latency);
      if (misses.max_fill > worst_fill) worst_fill = misses.max_fill;
      fills += misses.fills;
    end
    report_figure("l2_hit_latency", $sformatf("%0d", worst), $sformatf("%0d", L2_HIT_CYCLES),
                  worst <= L2_HIT_CYCLES);
    report_figure("l2_hit_miss_to_fill", fills == 64 ? $sformatf("%0d", worst_fill) : "none",
                  $sformatf("%0d", L2_MISS_TO_FILL_CYCLES),
                  fills == 64 && worst_fill <= L2_MISS_TO_FILL_CYCLES);
    $display("l2 hit latency: %0d L2 hits, %0d misses matched to their fills", 64, fills);
  endtask

  task automatic test_measure_l2_throughput();
    ctx_t ctx;
    bit [63:0] base;
    int window;
    real rate;
    real answer_rate;
    base = 64'h0000_0000_2000_0000;
    ctx = flat_world(1024, base);
    for (int i = 0; i < 1024; i++) traffic.add(ctx, base + 64'(i) * 4096, 0);
    traffic.store_percent = 0;
    traffic.amo_percent = 0;
    traffic.attribute_percent = 0;
    traffic.prefetch_percent = 0;
    traffic.user_percent = 100;
    axi.latency = 10;
    axi.jitter = 0;
    reset_block(5);
    warm(ctx, base, 1024);
    start_traffic(100000, 0);
    wait_cycles(300);
    window = 2000;
    sb.open_window();
    sb.accept_from = cycle;
    sb.accept_until = '1;
    misses.open_window();
    window_open = 1;
    grant_target_window = 1;
    wait_cycles(window);
    window_open = 0;
    grant_target_window = 0;
    sb.accept_until = cycle;
    misses.close_window(cycle, GRANT_BOUND);

    // Lookups at the bank inputs, and the wait of each from its port queue to its bank
    rate = real'(misses.grants + misses.unmatched) / real'(window);
    answer_rate = real'(sb.window_slow_answers) / real'(window);
    report_figure("l2_hit_throughput", $sformatf("%0.2f", rate), $sformatf("%0.1f", L2_HIT_RATE),
                  rate >= L2_HIT_RATE);
    report_figure("grant_wait_max", misses.grants ? $sformatf("%0d", misses.max_wait) : "none",
                  $sformatf("%0d", GRANT_BOUND),
                  misses.grants != 0 && misses.unmatched == 0 && misses.max_wait <= GRANT_BOUND);
    $display("FIGURE grant_wait_mean %0.1f no target make test", misses.mean_wait());
    $display("l2 hit throughput window: %0d cycles, %0d answers, %0d past the L1 (%0.2f per cycle), %0d reads",
             window, sb.window_answers, sb.window_slow_answers, answer_rate, window_ar_count);
    $display("grant waits: %0d misses queued, %0d granted, %0d grants unmatched, %0d over %0d cycles, by 8-cycle steps %p",
             misses.misses, misses.grants, misses.unmatched, misses.over_bound, GRANT_BOUND,
             misses.wait_histogram);
    foreach (agents[p]) agents[p].budget = 0;
    drain(20000);

    // Every lookup accepted in the window and answered past the L1 counts, also
    // one accepted without a free MSHR, so the check is at least as strict as
    // the target.
    report_figure("l2_hit_answer_time_max", sb.accepted_slow_answers ? $sformatf("%0d", sb.accepted_max_slow) : "none",
                  $sformatf("%0d", L2_HIT_ANSWER_BOUND),
                  sb.accepted_slow_answers != 0 && sb.accepted_max_slow <= L2_HIT_ANSWER_BOUND);
    $display("l2 hit answer time: %0d lookups accepted in the window answered past the L1, longest %0d cycles",
             sb.accepted_slow_answers, sb.accepted_max_slow);
  endtask

  // The walk workload: 1 GiB of guest 4 KiB pages over host 2 MiB pages
  localparam bit [63:0] WALK_VA = 64'h0000_0040_0000_0000;
  localparam bit [55:0] WALK_DATA_GPA = 56'h0000_4000_0000;
  localparam bit [55:0] WALK_POOL_GPA = 56'h0001_0000_0000;
  localparam bit [55:0] WALK_HOST_OFFSET = 56'h0010_0000_0000;
  localparam int unsigned WALK_PAGES = 262144;

  function automatic ctx_t walk_world();
    ctx_t ctx;
    bit [55:0] g_root;
    bit [55:0] root;
    bit [55:0] level2;
    bit [55:0] level1;
    g_root = world.g_tables.new_root(MODE_SV48);
    for (bit [55:0] gpa = WALK_DATA_GPA; gpa < WALK_DATA_GPA + 56'h4000_0000; gpa += 56'h20_0000)
      void'(world.g_tables.map(g_root, MODE_SV48, 64'(gpa), 1,
                               make_pte(44'((gpa + WALK_HOST_OFFSET) >> 12), PTE_LEAF_ALL)));
    for (bit [55:0] gpa = WALK_POOL_GPA; gpa < WALK_POOL_GPA + 56'h40_0000; gpa += 56'h20_0000)
      void'(world.g_tables.map(g_root, MODE_SV48, 64'(gpa), 1,
                               make_pte(44'((gpa + WALK_HOST_OFFSET) >> 12),
                                        PTE_V | PTE_R | PTE_W | PTE_U | PTE_A | PTE_D)));
    root = WALK_POOL_GPA;
    level2 = WALK_POOL_GPA + 56'h1000;
    level1 = WALK_POOL_GPA + 56'h2000;
    mem.poke(root + WALK_HOST_OFFSET + 8 * 0, make_pte(44'(level2 >> 12), PTE_V));
    mem.poke(level2 + WALK_HOST_OFFSET + 8 * 256, make_pte(44'(level1 >> 12), PTE_V));
    for (int i = 0; i < 512; i++)
      mem.poke(level1 + WALK_HOST_OFFSET + 56'(i) * 8,
               make_pte(44'((WALK_POOL_GPA + 56'h20_0000 + 56'(i) * 4096) >> 12), PTE_V));
    mem.gen_enable = 1;
    mem.gen_base = WALK_POOL_GPA + 56'h20_0000 + WALK_HOST_OFFSET;
    mem.gen_words = WALK_PAGES;
    mem.gen_ppn_base = 44'(WALK_DATA_GPA >> 12);
    mem.gen_flags = PTE_LEAF_ALL;
    mem.gen_multiplier = 32'h0002_9E3B | 32'd1;
    mem.gen_offset = $urandom_range(WALK_PAGES - 1);
    ctx = '0;
    ctx.v = 1;
    ctx.s1_mode = MODE_SV48;
    ctx.asid = 16'h00A1;
    ctx.s1_root = 44'(root >> 12);
    ctx.g_mode = MODE_SV48;
    ctx.vmid = 14'h0A1;
    ctx.g_root = 44'(g_root >> 12);
    traffic.sweep_enable = 1;
    traffic.sweep_ctx = ctx;
    traffic.sweep_base = WALK_VA;
    traffic.sweep_pages = WALK_PAGES;
    traffic.sweep_next = $urandom_range(WALK_PAGES - 1);
    traffic.attribute_percent = 0;
    traffic.store_percent = 0;
    traffic.amo_percent = 0;
    traffic.prefetch_percent = 0;
    traffic.user_percent = 100;
    return ctx;
  endfunction

  task automatic test_measure_walk();
    int window;
    real reads;
    real rate;
    void'(walk_world());
    axi.latency = 100;
    axi.jitter = 0;
    reset_block(5);
    start_traffic(100000, 0);
    wait_cycles(2000);
    window = 8000;
    sb.open_window();
    window_ar_count = 0;
    window_open = 1;
    wait_cycles(window);
    window_open = 0;
    reads = sb.window_answers ? real'(window_ar_count) / real'(sb.window_answers) : 0.0;
    rate = sb.window_answers ? real'(window) / real'(sb.window_answers) : real'(window);
    report_figure("walk_reads_per_walk", sb.window_answers ? $sformatf("%0.2f", reads) : "none",
                  $sformatf("%0.1f", READS_PER_WALK), sb.window_answers != 0 && reads <= READS_PER_WALK);
    report_figure("walk_cycles_per_walk", sb.window_answers ? $sformatf("%0.1f", rate) : "none",
                  $sformatf("%0.0f", CYCLES_PER_WALK), sb.window_answers != 0 && rate <= CYCLES_PER_WALK);
    $display("walk window: %0d walks answered, %0d reads (%0d lines), %0d cycles",
             sb.window_answers, window_ar_count, axi.line_reads, window);
    foreach (agents[p]) agents[p].budget = 0;
    drain(40000);
  endtask

  // Fences one at a time under the walk workload, from every core in turn, so
  // none has a fence queued ahead of it. Each fence is measured with every
  // bank at least 90 % full of 4 KiB entries of the workload, so the ASID-
  // and VMID-wide fences sweep nearly every set. The entries are held by
  // 64 address spaces (32 VMIDs of two ASIDs, sharing the workload's tables),
  // each with 32 consecutive pages, so that four spaces fill each set and a
  // wide fence removes at most two of them. The pages that fences
  // removed are looked up again before a fence would find a bank under 90 %.
  localparam int SYNC_FENCES = 100;  // of each kind
  localparam int SYNC_KINDS = 3;
  localparam int SYNC_SPACES = 64;
  localparam int SYNC_SPACE_PAGES = 32;
  localparam int SYNC_SPACE_GROUPS = SYNC_SPACES / L2_WAYS;  // spaces of one group share their pages
  localparam int SYNC_FULL_PERCENT = 90;
  localparam int SYNC_REFILL_LATENCY = 10;
  localparam int SYNC_SETTLE = 300;
  localparam int BANK_4K_ENTRIES = L2_SETS * L2_WAYS;

  ctx_t sync_spaces[SYNC_SPACES];
  bit   sync_held[SYNC_SPACES][SYNC_SPACE_PAGES];  // filled and not removed by a fence since

  function automatic bit [63:0] sync_page(int space, int index);
    return WALK_VA + (64'((space % SYNC_SPACE_GROUPS) * SYNC_SPACE_PAGES + index) << 12);
  endfunction

  // Entries of the spaces that each bank holds at least. The pages of one
  // space are consecutive, so no two pages of a set come from one space, and
  // a fill of the background traffic replaces an entry without emptying a way.
  function automatic int sync_bank_held(int bank);
    int count;
    count = 0;
    for (int space = 0; space < SYNC_SPACES; space++)
      for (int index = bank; index < SYNC_SPACE_PAGES; index += NUM_BANKS)
        if (sync_held[space][index]) count++;
    return count;
  endfunction

  function automatic int sync_least_held();
    int least;
    least = BANK_4K_ENTRIES;
    for (int bank = 0; bank < NUM_BANKS; bank++)
      if (sync_bank_held(bank) < least) least = sync_bank_held(bank);
    return least;
  endfunction

  // Lookups of every page not held, from ports spread over the cores, with
  // memory at 10 cycles and no new lookups of the workload. A page is back
  // once the scoreboard has seen its translation again. The walk workload
  // then runs at 100 cycles for SYNC_SETTLE cycles before the next fence.
  task automatic sync_refill(bit settle);
    longint unsigned keys[$];
    int waited;
    bit pending;
    foreach (agents[p]) agents[p].budget = 0;
    axi.latency = SYNC_REFILL_LATENCY;
    for (int space = 0; space < SYNC_SPACES; space++)
      for (int index = 0; index < SYNC_SPACE_PAGES; index++)
        if (!sync_held[space][index]) begin
          int port;
          longint unsigned key;
          port = (space * SYNC_SPACE_PAGES + index) % NUM_PORTS;
          key = page_key(sync_spaces[space], sync_page(space, index));
          sb.translated.delete(key);
          keys.push_back(key);
          send(port, make_req(sync_spaces[space], sync_page(space, index) + 64'($urandom_range(4095)),
                              port % 2 ? ACCESS_FETCH : ACCESS_LOAD));
          sync_held[space][index] = 1;
        end
    waited = 0;
    pending = 1;
    while (pending && waited < 40000) begin
      @(negedge clk);
      waited++;
      pending = 0;
      foreach (keys[i]) if (!sb.translated.exists(keys[i])) pending = 1;
    end
    if (pending) sb.fail($sformatf("sync: %0d refill lookups not answered within %0d cycles", keys.size(), waited));
    axi.latency = 100;
    if (settle) begin
      start_traffic(100000, 0);
      wait_cycles(SYNC_SETTLE);
    end
  endtask

  // What a fence removes of the spaces
  function automatic void sync_remove(fence_t fence);
    for (int space = 0; space < SYNC_SPACES; space++) begin
      ctx_t ctx;
      ctx = sync_spaces[space];
      if (fence.kind == FENCE_HFENCE_GVMA) begin
        if (!fence.has_vmid || fence.vmid == ctx.vmid)
          for (int index = 0; index < SYNC_SPACE_PAGES; index++) sync_held[space][index] = 0;
      end else if (fence.kind == FENCE_HFENCE_VVMA && fence.vmid == ctx.vmid &&
                   (!fence.has_asid || fence.asid == ctx.asid)) begin
        for (int index = 0; index < SYNC_SPACE_PAGES; index++)
          if (!fence.has_addr || (fence.addr >> 12) == (sync_page(space, index) >> 12))
            sync_held[space][index] = 0;
      end
    end
  endfunction

  function automatic fence_t sync_fence(int group);
    int space;
    int pick;
    space = $urandom_range(SYNC_SPACES - 1);
    pick = $urandom_range(5);
    case (group)
      0: begin
        if (pick == 0)
          return make_fence(FENCE_SFENCE_VMA, 1, 64'h0000_0000_1000_0000 + 64'($urandom_range(65535)) * 4096, 1,
                            16'h0001, 0, 0);
        return make_fence(FENCE_HFENCE_VVMA, 1, sync_page(space, $urandom_range(SYNC_SPACE_PAGES - 1)), 1,
                          sync_spaces[space].asid, 1, sync_spaces[space].vmid);
      end
      1: begin
        if (pick < 2)
          return make_fence(FENCE_HFENCE_VVMA, 0, 0, 1, sync_spaces[space].asid, 1, sync_spaces[space].vmid);
        if (pick < 4)
          return make_fence(FENCE_HFENCE_VVMA, 0, 0, 1, 16'h0100 + 16'(pick), 1, sync_spaces[space].vmid);
        return make_fence(FENCE_SFENCE_VMA, 0, 0, 1, 16'h0001 + 16'(pick), 0, 0);
      end
      default: begin
        bit [63:0] gpa;
        gpa = 64'(WALK_DATA_GPA) + 64'($urandom_range(262143)) * 4096;
        if (pick == 0) return make_fence(FENCE_HFENCE_GVMA, 1, gpa, 0, 0, 1, sync_spaces[space].vmid);
        return make_fence(FENCE_HFENCE_GVMA, 1, gpa, 0, 0, 1, 14'h0F0 + 14'(pick));
      end
    endcase
  endfunction

  task automatic test_measure_sync();
    ctx_t ctx;
    string names[SYNC_KINDS];
    int targets[SYNC_KINDS];
    int worst[SYNC_KINDS];
    int count[SYNC_KINDS];
    int least[SYNC_KINDS];
    longint unsigned total[SYNC_KINDS];
    int missing;
    int refills;
    longint unsigned refill_cycles;
    int hits[NUM_BANKS];
    int probe_reads;
    int answers;
    int reads;
    longint unsigned start;
    names = '{"sync_single_address", "sync_asid_wide", "sync_gvma_address"};
    targets = '{SYNC_ADDRESS_CYCLES, SYNC_WIDE_CYCLES, SYNC_WIDE_CYCLES};
    worst = '{0, 0, 0};
    count = '{0, 0, 0};
    least = '{BANK_4K_ENTRIES, BANK_4K_ENTRIES, BANK_4K_ENTRIES};
    total = '{0, 0, 0};
    missing = 0;
    refills = 0;
    refill_cycles = 0;
    ctx = walk_world();
    for (int space = 0; space < SYNC_SPACES; space++) begin
      sync_spaces[space] = ctx;
      sync_spaces[space].asid = 16'h00C0 + 16'(space);
      sync_spaces[space].vmid = 14'h0B0 + 14'(space / 2);
    end
    foreach (sync_held[space, index]) sync_held[space][index] = 0;
    xc_enable = 1'b1;
    axi.jitter = 0;
    reset_block(5);
    wait_fences(2000);

    // Fill, then look every page up from another core: a walk means the
    // bank did not keep it
    sync_refill(0);
    foreach (hits[bank]) hits[bank] = 0;
    probe_reads = axi.ar_count;
    for (int space = 0; space < SYNC_SPACES; space++)
      for (int index = 0; index < SYNC_SPACE_PAGES; index++) begin
        int port;
        port = (space * SYNC_SPACE_PAGES + index + 2) % NUM_PORTS;
        send(port, make_req(sync_spaces[space], sync_page(space, index), port % 2 ? ACCESS_FETCH : ACCESS_LOAD));
      end
    drain(40000);
    probe_reads = axi.ar_count - probe_reads;
    for (int space = 0; space < SYNC_SPACES; space++)
      for (int index = 0; index < SYNC_SPACE_PAGES; index++)
        if (walk_monitor().walks_of(sync_spaces[space], sync_page(space, index)) == 1) hits[index % NUM_BANKS]++;
    for (int bank = 0; bank < NUM_BANKS; bank++)
      sb.check(hits[bank] * 100 >= SYNC_FULL_PERCENT * BANK_4K_ENTRIES,
               $sformatf("sync: bank %0d held %0d of the %0d pages filled into it, under %0d %%", bank, hits[bank],
                         SYNC_SPACES * SYNC_SPACE_PAGES / NUM_BANKS, SYNC_FULL_PERCENT));
    $display("sync: after the fill the banks hit %p of %0d pages each, %0d reads in the look-up pass", hits,
             SYNC_SPACES * SYNC_SPACE_PAGES / NUM_BANKS, probe_reads);

    // The walk workload at 100 cycles
    axi.latency = 100;
    start_traffic(100000, 0);
    wait_cycles(2000);
    answers = sb.answers;
    reads = axi.ar_count;
    start = cycle;
    for (int i = 0; i < SYNC_KINDS * SYNC_FENCES; i++) begin
      int group;
      int core;
      int completed;
      int held;
      fence_t fence;
      group = i % SYNC_KINDS;
      core = (i / SYNC_KINDS) % NUM_CORES;
      if (sync_least_held() * 100 < SYNC_FULL_PERCENT * BANK_4K_ENTRIES) begin
        longint unsigned refill_start;
        refill_start = cycle;
        sync_refill(1);
        refills++;
        refill_cycles += cycle - refill_start;
      end
      held = sync_least_held();
      if (held < least[group]) least[group] = held;
      fence = sync_fence(group);
      wait_cycles($urandom_range(16));
      completed = fencers[core].completed;
      void'(fencers[core].items.try_put(fence));
      wait_fences(2000);
      sync_remove(fence);
      if (fencers[core].completed != completed + 1) begin
        missing++;
        continue;
      end
      count[group]++;
      total[group] += fencers[core].latencies[$];
      if (int'(fencers[core].latencies[$]) > worst[group]) worst[group] = int'(fencers[core].latencies[$]);
    end
    for (int group = 0; group < SYNC_KINDS; group++) begin
      report_figure(names[group], count[group] == SYNC_FENCES ? $sformatf("%0d", worst[group]) : "none",
                    $sformatf("%0d", targets[group]), count[group] == SYNC_FENCES && worst[group] <= targets[group]);
      $display("FIGURE %s_mean %0.1f no target make test", names[group],
               count[group] ? real'(total[group]) / real'(count[group]) : 0.0);
      $display("FIGURE %s_least_held %0d no target make test", names[group], least[group]);
      sb.check(least[group] * 100 >= SYNC_FULL_PERCENT * BANK_4K_ENTRIES,
               $sformatf("%s: measured with a bank holding %0d of %0d entries of the spaces, under %0d %%",
                         names[group], least[group], BANK_4K_ENTRIES, SYNC_FULL_PERCENT));
    end
    $display("sync: %0d fences of each kind, %0d not done, %0d refills in %0d cycles, %0d answers and %0d reads in %0d cycles under them",
             SYNC_FENCES, missing, refills, refill_cycles, sb.answers - answers, axi.ar_count - reads, cycle - start);
    foreach (agents[p]) agents[p].budget = 0;
    drain(40000);
  endtask

`include "tb_top_epoch_tests.svh"

  // TEST SELECTION
  // The walk-answer tests run from initial blocks of their own, one for each
  // file of tests, which the main block starts and waits for. The simulator
  // builds each initial block, with every task that it calls, as one C++
  // function, and one function that held every test took the C++ compiler
  // of the optimized coverage build over 45 minutes.
  int unsigned block_start = 0;  // the block that runs the test, 0 for the main one
  bit          block_done = 1'b0;

  initial begin
    wait (block_start == 1);
    case (test_name)
      "place_banks": test_place_banks();
      "place_one_bank": test_place_one_bank();
      "place_random": test_place_random();
      default: $fatal(1, "test %s started in the wrong block", test_name);
    endcase
    block_done = 1'b1;
  end

  initial begin
    wait (block_start == 2);
    case (test_name)
      "ansfence_sweep": test_ansfence_sweep();
      "ansfence_held": test_ansfence_held();
      "ansfence_random": test_ansfence_random();
      default: $fatal(1, "test %s started in the wrong block", test_name);
    endcase
    block_done = 1'b1;
  end

  initial begin
    wait (block_start == 3);
    case (test_name)
      "join_offer": test_join_offer();
      "join_pending": test_join_pending();
      "join_random": test_join_random();
      default: $fatal(1, "test %s started in the wrong block", test_name);
    endcase
    block_done = 1'b1;
  end

  initial begin
    mem = new();
    sb = new(mem);
    traffic = new();
    world = new(mem, traffic);
    axi = new(mem);
    far = new();
    misses = new();
    foreach (agents[p]) agents[p] = new(p);
    foreach (fencers[c]) fencers[c] = new(c);
    rst_n = 1'b0;
    far_rst_n = 1'b1;
    xc_enable = 1'b0;
    lookup_valid = '0;
    lookup = '0;
    fence_valid = '0;
    fence = '0;
    xc_ack_valid_in = 1'b0;
    xc_ack_in = '0;
    xc_req_valid_in = 1'b0;
    xc_req_in = '0;
    axi_arready = 1'b0;
    axi_rvalid = 1'b0;
    axi_rid = '0;
    axi_rdata = '0;
    axi_rresp = '0;
    axi_rlast = 1'b0;
    watchdog_cycles = 400000;
    no_answer_cycles = 20000;
    last_reset_cycle = 0;
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=NAME given");
    $display("tb_top: test %s", test_name);
    case (test_name)
      "smoke": test_smoke();
      "random": test_random();
      "high_frames": test_high_frames();
      "high_frames_random": test_high_frames_random();
      "guest_2m_host_4k": test_guest_2m_host_4k();
      "coalesce": test_coalesce();
      "misaligned": test_misaligned();
      "implicit_g_perm": test_implicit_g_perm();
      "context_alias": test_context_alias();
      "l2_capacity": test_l2_capacity();
      "coalesce_storm": test_coalesce_storm();
      "progress_storm": test_progress_storm();
      "progress_storm_dense": test_progress_storm_dense();
      "progress_storm_bank": test_progress_storm_bank();
      "progress_storm_loaded": test_progress_storm_loaded();
      "progress_storm_sweeps": test_progress_storm_sweeps();
      "fault_region": test_fault_region();
      "fault_progress": test_fault_progress();
      "fault_progress_vs": test_fault_progress_vs();
      "fault_progress_guest": test_fault_progress_guest();
      "fault_progress_global": test_fault_progress_global();
      "fault_progress_implicit": test_fault_progress_implicit();
      "fault_progress_bare": test_fault_progress_bare();
      "fault_progress_bare_vvma": test_fault_progress_bare_vvma();
      "axi_backpressure": test_axi_backpressure();
      "axi_error": test_axi_error();
      "mshr_flood": test_mshr_flood();
      "bound_one_bank": test_bound_one_bank();
      "bound_after_sweep": test_bound_after_sweep();
      "bound_walk_rounds": test_bound_walk_rounds();
      "perm_mix": test_perm_mix();
      "reset_traffic": test_reset_traffic();
      "fence_basic": test_fence_basic();
      "fence_global": test_fence_global();
      "fence_guest_superpage": test_fence_guest_superpage();
      "fence_gvma_table": test_fence_gvma_table();
      "fence_walk_cache_line": test_fence_walk_cache_line();
      "fence_sweep_answers": test_fence_sweep_answers();
      "xc_reset": test_xc_reset();
      "fence_all_cores": test_fence_all_cores();
      "reset_fences": test_reset_fences();
      "fence_walk_race": test_fence_walk_race();
      "xc_stale_ack_toggle": test_xc_stale_ack_toggle();
      "xc_duplicate_ack": test_xc_duplicate_ack();
      "walk_fence_loop": test_walk_fence_loop();
      "fill_broadcast_cycle": test_fill_broadcast_cycle();
      "hit_broadcast_cycle": test_hit_broadcast_cycle();
      "l1_dropped_install": test_l1_dropped_install();
      "scenario_1", "scenario_2", "scenario_3", "scenario_4": test_random_scenario(0);
      "corner_1", "corner_2", "corner_3", "corner_4": test_random_scenario(1);
      "access_fault_final": test_access_fault_final();
      "guest_512g_host_2m": test_guest_512g_host_2m();
      "measure_l2_latency": test_measure_l2_latency();
      "measure_l2_throughput": test_measure_l2_throughput();
      "measure_walk": test_measure_walk();
      "measure_sync": test_measure_sync();
      "epoch_age_storm": test_epoch_age_storm();
      "epoch_l1_storm": test_epoch_l1_storm();
      "epoch_l1_storm_xc": test_epoch_l1_storm_xc();
      "epoch_l1_storm_dense": test_epoch_l1_storm_dense();
      "reset_twice_late_resync": test_reset_twice_late_resync();
      "fill_write_broadcast": test_fill_write_broadcast();
      "sweep_fill_collision": test_sweep_fill_collision();
      "age_dense_broadcasts": test_age_dense_broadcasts();
      "reset_turn_incoming": test_reset_turn_incoming();
      "place_banks", "place_one_bank", "place_random": begin
        block_start = 1;
        wait (block_done);
      end
      "ansfence_sweep", "ansfence_held", "ansfence_random": begin
        block_start = 2;
        wait (block_done);
      end
      "join_offer", "join_pending", "join_random": begin
        block_start = 3;
        wait (block_done);
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    wait_cycles(20);
    if (sb.outstanding != 0) sb.report_missing(cycle);
    $display("tb_top %s: answers by path: no walk %0d, L1 hit %0d, L2 hit %0d, walk %0d, refetch %0d",
             test_name, sb.path_count[PATH_NO_WALK], sb.path_count[PATH_L1_HIT],
             sb.path_count[PATH_L2_HIT], sb.path_count[PATH_WALK], sb.path_count[PATH_REFETCH]);
    $display("tb_top %s: answers by fault reason: %p, by stage: %p", test_name, sb.reason_count,
             sb.stage_count);
    $display("tb_top %s: %0d lookups answered, %0d reads, %0d cycles", test_name, sb.answers,
             axi.ar_count, cycle);
    $display("tb_top %s: %0d passed, %0d failed", test_name, sb.passed, sb.failed);
    if (sb.failed != 0) $error("tb_top %s failed", test_name);
    $finish;
  end
