  // HIGH FRAMES
  localparam bit [55:0] FRAME_S1_ROOT = 56'h0008_0000_0000;
  localparam int FRAME_KINDS = 10;

  // First-stage and VS-stage leaves serve S-mode lookups. G-stage leaves take
  // PTE_LEAF_ALL, because the G stage needs U.
  localparam bit [63:0] FRAME_S1_FLAGS = PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D;

  // Frames up to bit 43, each aligned by the leaf's level where it is used
  localparam bit [43:0] FRAME_VALUES[11] = '{
    44'h040_0000_0123, 44'h080_0000_0123, 44'h100_0000_0123, 44'h200_0000_0123,
    44'h400_0000_0123, 44'h800_0000_0123, 44'hfff_ffff_ffff, 44'hfc0_0000_0000,
    44'haaa_aaaa_aaaa, 44'h555_5555_5555, 44'hfed_cba9_8765
  };

  typedef enum int {
    FRAME_PATH_WALK,
    FRAME_PATH_L2,
    FRAME_PATH_L1
  } frame_path_e;

  // Answers at the ports, read between edges
  lookup_rsp_t     frame_answer[NUM_PORTS];
  bit              frame_answered[NUM_PORTS];
  longint unsigned frame_accept[NUM_PORTS][TAGS];
  bit              frame_walked[NUM_PORTS][TAGS];  // neither a pass-through nor a Bare over Bare lookup
  int              frame_high_fast;  // frame bits 43:38 not all clear, answered in two cycles
  int              frame_high_slow;

  always @(negedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (lookup_valid[p] && lookup_ready[p]) begin
          frame_accept[p][lookup[p].tag] = cycle;
          frame_walked[p][lookup[p].tag] = lookup[p].ctx.s1_mode != MODE_BARE ||
                                           (lookup[p].ctx.v && lookup[p].ctx.g_mode != MODE_BARE);
        end
        if (answer_valid[p]) begin
          frame_answer[p] = answer[p];
          frame_answered[p] = 1;
          if (answer[p].fault == FAULT_NONE && answer[p].ppn[43:38] != 0 &&
              frame_walked[p][answer[p].tag]) begin
            if (cycle - frame_accept[p][answer[p].tag] == 64'(L1_HIT_CYCLES)) frame_high_fast++;
            else frame_high_slow++;
          end
        end
      end
    end
  end

  function automatic string frame_path_name(frame_path_e path);
    case (path)
      FRAME_PATH_WALK: return "walk";
      FRAME_PATH_L2: return "L2 hit";
      default: return "L1 hit";
    endcase
  endfunction

  // One lookup alone. The model must give the frame built by hand, and the
  // block must give the model's answer over the named path.
  task automatic frame_lookup(string label, int port, lookup_req_t request, bit [43:0] frame,
                              frame_path_e path);
    model_rsp_t expected[$];
    longint unsigned latency;
    int reads;
    string where;
    where = $sformatf("%s, %s on port %0d, va %h", label, frame_path_name(path), port, request.vaddr);
    sb.model.legal_answers(request, cycle, cycle, expected);
    sb.check(expected.size() == 1 && expected[0].rsp.fault == FAULT_NONE && expected[0].rsp.ppn == frame,
             $sformatf("%s: the model gives %s, frame %h built", where,
                       tb_scoreboard::describe_rsp(expected[0].rsp), frame));
    reads = axi.ar_count;
    frame_answered[port] = 0;
    single(port, request, latency);
    sb.check(frame_answered[port] && frame_answer[port].fault == expected[0].rsp.fault &&
             frame_answer[port].ppn == expected[0].rsp.ppn,
             $sformatf("%s: answer %s, model %s", where, tb_scoreboard::describe_rsp(frame_answer[port]),
                       tb_scoreboard::describe_rsp(expected[0].rsp)));
    case (path)
      FRAME_PATH_WALK:
        sb.check(axi.ar_count > reads, $sformatf("%s: answered without a read", where));
      FRAME_PATH_L2:
        sb.check(axi.ar_count == reads && latency <= 64'(L2_HIT_CYCLES),
                 $sformatf("%s: %0d reads, answered after %0d cycles", where, axi.ar_count - reads, latency));
      default:
        sb.check(axi.ar_count == reads && latency == 64'(L1_HIT_CYCLES),
                 $sformatf("%s: %0d reads, answered after %0d cycles", where, axi.ar_count - reads, latency));
    endcase
  endtask

  // A page looked up by a walk on a data port, by an L2 hit on the same
  // core's instruction port and by an L1 hit on the data port. A superpage is
  // also looked up on another of its 4 KiB pages from the data port's L1.
  task automatic frame_paths(string label, int core, ctx_t ctx, bit [63:0] vaddr, bit [43:0] frame,
                             int level, bit [63:0] other_offset);
    lookup_req_t load;
    lookup_req_t fetch;
    load = make_req(ctx, vaddr, ACCESS_LOAD, 1);
    fetch = make_req(ctx, vaddr, ACCESS_FETCH, 1);
    frame_lookup(label, 2 * core, load, frame, FRAME_PATH_WALK);
    frame_lookup(label, 2 * core + 1, fetch, frame, FRAME_PATH_L2);
    frame_lookup(label, 2 * core, load, frame, FRAME_PATH_L1);
    if (level > 0) begin
      bit [63:0] base;
      base = vaddr & ~(level_bytes(level) - 1);
      load.vaddr = base + other_offset;
      frame_lookup(label, 2 * core, load, frame - 44'((vaddr - base) >> 12) + 44'(other_offset >> 12),
                   FRAME_PATH_L1);
    end
  endtask

  function automatic bit [43:0] frame_aligned(bit [43:0] frame, int level);
    return frame & ~((44'd1 << (LEVEL_VPN_W * level)) - 1);
  endfunction

  task automatic test_high_frames();
    tb_pt_builder tables;
    tb_vm vm39;
    tb_vm vm48;
    tb_vm vm_bare;
    ctx_t sv39;
    ctx_t sv48;
    ctx_t sv39_1g;
    ctx_t g39;
    ctx_t g48;
    ctx_t vs48_g48;
    ctx_t vs39_g39;
    ctx_t vs48_bare;
    ctx_t vs39_bare;
    bit [63:0] vaddr[FRAME_KINDS][$];
    bit [43:0] frame[FRAME_KINDS][$];
    int level[FRAME_KINDS];
    ctx_t ctx[FRAME_KINDS];
    string label[FRAME_KINDS];
    bit clash;
    int core;

    // Sv39 context with its root at frame 0x800000, as the first case needs
    tables = new(mem, SPACE_S1, FRAME_S1_ROOT, FRAME_S1_ROOT + TABLE_POOL_BYTES, 0);
    if (tables.new_root(MODE_SV39) != FRAME_S1_ROOT) $fatal(1, "high_frames: root not at %h", FRAME_S1_ROOT);
    tables.own_root(FRAME_S1_ROOT, MODE_SV39, 16'h0013, 0);
    sv39 = '0;
    sv39.s1_mode = MODE_SV39;
    sv39.asid = 16'h0013;
    sv39.s1_root = FRAME_S1_ROOT[55:12];

    sv48 = world.new_ctx(0, MODE_SV48, 16'h0181, null);
    sv39_1g = world.new_ctx(0, MODE_SV39, 16'h0182, null);
    vm39 = world.new_vm(MODE_SV39, 14'h181);
    vm48 = world.new_vm(MODE_SV48, 14'h182);
    vm_bare = world.new_vm(MODE_BARE, 14'h183);
    g39 = world.new_ctx(1, MODE_BARE, 0, vm39);
    g48 = world.new_ctx(1, MODE_BARE, 0, vm48);
    vs48_g48 = world.new_ctx(1, MODE_SV48, 16'h0183, vm48);
    vs39_g39 = world.new_ctx(1, MODE_SV39, 16'h0184, vm39);
    vs48_bare = world.new_ctx(1, MODE_SV48, 16'h0185, vm_bare);
    vs39_bare = world.new_ctx(1, MODE_SV39, 16'h0186, vm_bare);

    if (tables.map(FRAME_S1_ROOT, MODE_SV39, 64'h0000_0000_0002_7000, 0,
                   make_pte(44'h040_0000_0123, FRAME_S1_FLAGS)) == 0)
      $fatal(1, "high_frames: leaf of VA 0x27000 not placed");

    // Leaves of every kind, one per frame value
    label = '{"Sv39 4 KiB leaf", "Sv48 2 MiB leaf", "Sv39 1 GiB leaf", "Sv48 512 GiB leaf",
              "Sv39x4 4 KiB G-stage leaf under a Bare VS stage",
              "Sv48x4 2 MiB G-stage leaf under a Bare VS stage",
              "Sv48x4 4 KiB G-stage leaf under an Sv48 VS stage",
              "Sv39x4 1 GiB G-stage leaf under an Sv39 2 MiB VS leaf",
              "Sv48 4 KiB VS leaf over a Bare G stage", "Sv39 1 GiB VS leaf over a Bare G stage"};
    level = '{0, 1, 2, 3, 0, 1, 0, 1, 0, 2};
    ctx = '{sv39, sv48, sv39_1g, sv48, g39, g48, vs48_g48, vs39_g39, vs48_bare, vs39_bare};
    foreach (FRAME_VALUES[i]) begin
      bit [63:0] page;
      bit [43:0] base;
      bit [55:0] gpa;

      // First stage, V=0
      page = 64'h0000_0000_0002_8000 + 64'(i) * 64'h1000;
      base = FRAME_VALUES[i];
      clash = tables.map(FRAME_S1_ROOT, MODE_SV39, page, 0, make_pte(base, FRAME_S1_FLAGS)) == 0;
      vaddr[0].push_back(page + 64'h0000_0000_0000_0abc);
      frame[0].push_back(base);

      page = 64'hFFFF_8000_4000_0000 + 64'(i) * 64'h20_0000;
      base = frame_aligned(FRAME_VALUES[i], 1);
      clash |= world.map_leaf(sv48, null, page, 1, make_pte(base, FRAME_S1_FLAGS)) == 0;
      vaddr[1].push_back(page + 64'h0001_5678);
      frame[1].push_back(base + 44'h15);

      page = 64'hFFFF_FFC0_0000_0000 + 64'(i) * 64'h4000_0000;
      base = frame_aligned(FRAME_VALUES[i], 2);
      clash |= world.map_leaf(sv39_1g, null, page, 2, make_pte(base, FRAME_S1_FLAGS)) == 0;
      vaddr[2].push_back(page + 64'h1234_5008);
      frame[2].push_back(base + 44'h1_2345);

      page = 64'h0000_4000_0000_0000 + 64'(i) * 64'h80_0000_0000;
      base = frame_aligned(FRAME_VALUES[i], 3);
      clash |= world.map_leaf(sv48, null, page, 3, make_pte(base, FRAME_S1_FLAGS)) == 0;
      vaddr[3].push_back(page + 64'h5a_bcde_f010);
      frame[3].push_back(base + 44'h5ab_cdef);

      // G stage under a Bare VS stage
      gpa = 56'h0000_0100_0000_0000 + 56'(i) * 56'h1000;
      base = FRAME_VALUES[i];
      clash |= world.map_g(vm39, gpa, 0, make_pte(base, PTE_LEAF_ALL)) == 0;
      vaddr[4].push_back(64'(gpa) + 64'h0000_0000_0000_0ff8);
      frame[4].push_back(base);

      gpa = 56'h0003_0000_0000_0000 + 56'(i) * 56'h20_0000;
      base = frame_aligned(FRAME_VALUES[i], 1);
      clash |= world.map_g(vm48, gpa, 1, make_pte(base, PTE_LEAF_ALL)) == 0;
      vaddr[5].push_back(64'(gpa) + 64'h0001_3abc);
      frame[5].push_back(base + 44'h13);

      // G stage under a paged VS stage
      gpa = GUEST_DATA_GPA + 56'(i) * 56'h1000;
      page = 64'h0000_7FFF_0000_0000 + 64'(i) * 64'h1000;
      base = FRAME_VALUES[i];
      clash |= world.map_leaf(vs48_g48, vm48, page, 0, make_pte(44'(gpa >> 12), FRAME_S1_FLAGS)) == 0;
      clash |= world.map_g(vm48, gpa, 0, make_pte(base, PTE_LEAF_ALL)) == 0;
      vaddr[6].push_back(page + 64'h0000_0000_0000_0123);
      frame[6].push_back(base);

      gpa = 56'h0000_0010_0000_0000 + 56'(i) * 56'h4000_0000;
      page = 64'h0000_0000_0060_0000 + 64'(i) * 64'h20_0000;
      base = frame_aligned(FRAME_VALUES[i], 2);
      clash |= world.map_leaf(vs39_g39, vm39, page, 1, make_pte(44'((gpa + 56'h0060_0000) >> 12),
                                                               FRAME_S1_FLAGS)) == 0;
      clash |= world.map_g(vm39, gpa, 2, make_pte(base, PTE_LEAF_ALL)) == 0;
      vaddr[7].push_back(page + 64'h0000_7010);
      frame[7].push_back(base + 44'h607);

      // VS stage over a Bare G stage
      page = 64'h0000_0123_4000_0000 + 64'(i) * 64'h1000;
      base = FRAME_VALUES[i];
      clash |= world.map_leaf(vs48_bare, vm_bare, page, 0, make_pte(base, FRAME_S1_FLAGS)) == 0;
      vaddr[8].push_back(page + 64'h0000_0000_0000_0456);
      frame[8].push_back(base);

      page = 64'h0000_0000_4000_0000 + 64'(i) * 64'h4000_0000;
      base = frame_aligned(FRAME_VALUES[i], 2);
      clash |= world.map_leaf(vs39_bare, vm_bare, page, 2, make_pte(base, FRAME_S1_FLAGS)) == 0;
      vaddr[9].push_back(page + 64'h3fff_f000);
      frame[9].push_back(base + 44'h3_ffff);
      if (clash) $fatal(1, "high_frames: a leaf of frame %h clashes", FRAME_VALUES[i]);
    end

    // The reported case first, alone after reset, with a quick memory
    axi.latency = 2;
    axi.jitter = 2;
    reset_block(5);
    frame_lookup("Sv39 leaf of frame 0x40_0000_0123", 0, make_req(sv39, 64'h0000_0000_0002_7000, ACCESS_LOAD, 1),
                 44'h040_0000_0123, FRAME_PATH_WALK);

    // Every kind, frame and path
    core = 1;
    for (int kind = 0; kind < FRAME_KINDS; kind++) begin
      for (int i = 0; i < vaddr[kind].size(); i++) begin
        frame_paths($sformatf("%s of frame %h", label[kind], frame[kind][i]), core, ctx[kind], vaddr[kind][i],
                    frame[kind][i], level[kind], 64'h0000_0000_0000_1000);
        core = (core + 1) % NUM_CORES;
      end
    end
  endtask

  // The random test's world and traffic with host frames drawn over all 44
  // bits, counting answers whose frame has a bit of 43:38 set
  task automatic test_high_frames_random();
    tb_world::wide_frames = 1;
    frame_high_fast = 0;
    frame_high_slow = 0;
    test_random();

    // Second pass over the same pages, so that more answers come from the L1 and L2
    start_traffic(120, 20);
    drain(40000);
    $display("high_frames_random: %0d answers with frame bits 43:38 in two cycles, %0d later",
             frame_high_fast, frame_high_slow);
    sb.check(frame_high_fast >= 50 && frame_high_slow >= 50,
             $sformatf("only %0d two-cycle and %0d later answers with frame bits 43:38, 50 of each needed",
                       frame_high_fast, frame_high_slow));
  endtask
