  // WALK ANSWERS AGAINST FENCES
  // A miss's walk has read its last PTE, the PTE is changed and a fence is
  // raised while the answer is still on its way to the banks. Pages of one
  // context are spread over the banks and one per 64-byte line, so that no
  // walk finds its leaf in a line that an earlier walk read.
  localparam bit [63:0] ANSFENCE_HOST_VA = 64'h0000_0000_2A00_0000;
  localparam bit [63:0] ANSFENCE_GUEST_VA = 64'h0000_0000_3A00_0000;
  localparam bit [63:0] ANSFENCE_HIT_VA = 64'h0000_0000_4A00_0000;
  localparam bit [55:0] ANSFENCE_GPA = 56'h0000_1A00_0000;
  localparam int ANSFENCE_PAGES = 160;
  localparam int ANSFENCE_SPARES = 64;    // guest physical pages that a changed VS leaf may point to
  localparam int ANSFENCE_HIT_PAGES = 256;
  localparam int ANSFENCE_HIT_PORTS = 8;  // ports 2 up to this one carry the hits
  localparam int ANSFENCE_OFFSETS = 21;
  localparam int ANSFENCE_HELD_ROUNDS = 40;
  localparam int ANSFENCE_RANDOM_PAGES = 16;  // of each context
  localparam int ANSFENCE_RANDOM_LOOKUPS = 300;  // per port, at least
  localparam int ANSFENCE_RANDOM_CHANGES = 120;
  localparam int ANSFENCE_RANDOM_CORES = 4;
  localparam bit [ASID_W-1:0] ANSFENCE_ASID = 16'h0AF1;
  localparam bit [ASID_W-1:0] ANSFENCE_OTHER_ASID = 16'h0AF2;
  localparam bit [ASID_W-1:0] ANSFENCE_GUEST_ASID = 16'h0AF3;
  localparam bit [ASID_W-1:0] ANSFENCE_HIT_ASID = 16'h0AF4;
  localparam bit [VMID_W-1:0] ANSFENCE_VMID = 14'h2A1;
  localparam bit [VMID_W-1:0] ANSFENCE_OTHER_VMID = 14'h2A2;

  // Fence scopes, by the space of the changed leaf
  localparam int ANSFENCE_BY_ADDRESS = 0;
  localparam int ANSFENCE_BY_SPACE = 1;  // ASID, or VMID for HFENCE.GVMA
  localparam int ANSFENCE_EVERY = 2;

  // Where the broadcast met the answer
  localparam int ANSFENCE_BEFORE_OFFER = 0;
  localparam int ANSFENCE_ON_OFFER = 1;
  localparam int ANSFENCE_TAKEN = 2;
  localparam int ANSFENCE_FILLED = 3;

  typedef struct {
    longint unsigned clock;
    fence_t          fence;
  } ansfence_broadcast_t;

  tb_vm                ansfence_vm;
  ctx_t                ansfence_host;
  ctx_t                ansfence_guest;
  ctx_t                ansfence_hit;
  leaf_rec_t           ansfence_host_leaf[$];
  leaf_rec_t           ansfence_vs_leaf[$];
  leaf_rec_t           ansfence_g_leaf[$];   // the spares follow the pages
  bit [43:0]           ansfence_frame = 44'h00_0A80_0000;

  // ANSWER MONITOR
  // Follows the walk answer of one page from its first offer to its fill
  // report, and every broadcast, on a clock of its own.
  bit                  ansfence_watching;
  bit [VPN_W-1:0]      ansfence_vpn;
  longint unsigned     ansfence_clock;
  longint unsigned     ansfence_offer;
  longint unsigned     ansfence_take;
  longint unsigned     ansfence_fill;
  int                  ansfence_entry;
  bit                  ansfence_entry_valid;
  int                  ansfence_offer_run;
  int                  ansfence_offer_longest;
  int                  ansfence_dropped;
  int                  ansfence_kept;
  bit                  ansfence_first_dropped;  // the first fill report of the page was dropped
  ansfence_broadcast_t ansfence_broadcasts[$];

`ifndef GATE_NETLIST
  always @(posedge clk) begin
    if (rst_n && ansfence_watching) begin
      ansfence_clock++;
      if (dut.inv_valid) ansfence_broadcasts.push_back('{clock: ansfence_clock, fence: dut.inv.fence});
      if (dut.walk_ans_valid && dut.walk_ans.tag.vpn == ansfence_vpn) begin
        if (ansfence_offer == NEVER) ansfence_offer = ansfence_clock;
        ansfence_offer_run++;
        if (dut.walk_ans_ready) begin
          if (ansfence_take == NEVER) ansfence_take = ansfence_clock;
          if (ansfence_offer_run > ansfence_offer_longest) ansfence_offer_longest = ansfence_offer_run;
          ansfence_offer_run = 0;
          ansfence_entry = int'(dut.walk_ans.entry);
          ansfence_entry_valid = 1;
        end
      end
      for (int b = 0; b < NUM_BANKS; b++)
        if (dut.fill_report_valid[b] && ansfence_entry_valid && int'(dut.fill_report[b].entry) == ansfence_entry) begin
          if (ansfence_fill == NEVER) begin
            ansfence_fill = ansfence_clock;
            ansfence_first_dropped = dut.fill_report[b].dropped;
          end
          if (dut.fill_report[b].dropped) ansfence_dropped++;
          else ansfence_kept++;
          ansfence_entry_valid = 0;
        end
    end
  end
`endif

  function automatic void ansfence_watch(bit [63:0] vaddr);
    ansfence_watching = 1;
    ansfence_vpn = vaddr[PAGE_OFFSET_W +: VPN_W];
    ansfence_offer = NEVER;
    ansfence_take = NEVER;
    ansfence_fill = NEVER;
    ansfence_entry_valid = 0;
    ansfence_offer_run = 0;
    ansfence_offer_longest = 0;
    ansfence_dropped = 0;
    ansfence_kept = 0;
    ansfence_first_dropped = 0;
    ansfence_broadcasts.delete();
  endfunction

  // The first broadcast of this fence from the mark on, or NEVER
  function automatic longint unsigned ansfence_broadcast_of(fence_t item, longint unsigned mark);
    foreach (ansfence_broadcasts[i])
      if (ansfence_broadcasts[i].clock > mark && same_fence(ansfence_broadcasts[i].fence, item))
        return ansfence_broadcasts[i].clock;
    return NEVER;
  endfunction

  function automatic int ansfence_broadcasts_between(longint unsigned first, longint unsigned last);
    int count;
    count = 0;
    foreach (ansfence_broadcasts[i])
      if (ansfence_broadcasts[i].clock >= first && ansfence_broadcasts[i].clock <= last) count++;
    return count;
  endfunction

  function automatic int ansfence_state(longint unsigned broadcast);
    if (ansfence_offer == NEVER || broadcast < ansfence_offer) return ANSFENCE_BEFORE_OFFER;
    if (ansfence_take == NEVER || broadcast <= ansfence_take) return ANSFENCE_ON_OFFER;
    if (ansfence_fill == NEVER || broadcast <= ansfence_fill) return ANSFENCE_TAKEN;
    return ANSFENCE_FILLED;
  endfunction

  // WORLD
  // Page i sits in line i of its leaf table and on bank i modulo NUM_BANKS
  function automatic bit [63:0] ansfence_offset(int i);
    return 64'(8 * i + i % 4) << 12;
  endfunction

  function automatic leaf_rec_t ansfence_newest_leaf();
    return world.leaves[world.leaves.size() - 1];
  endfunction

  function automatic void ansfence_world();
    ansfence_vm = world.new_vm(MODE_SV39, ANSFENCE_VMID);
    ansfence_host = world.new_ctx(0, MODE_SV39, ANSFENCE_ASID, null);
    ansfence_guest = world.new_ctx(1, MODE_SV39, ANSFENCE_GUEST_ASID, ansfence_vm);
    for (int i = 0; i < ANSFENCE_PAGES + ANSFENCE_SPARES; i++) begin
      if (world.map_g(ansfence_vm, ANSFENCE_GPA + 56'(ansfence_offset(i)), 0,
                      make_pte(44'h00_0A20_0000 + 44'(i), PTE_LEAF_ALL)) == 0)
        $fatal(1, "ansfence: G-stage page %0d clashes", i);
      ansfence_g_leaf.push_back(ansfence_newest_leaf());
    end
    for (int i = 0; i < ANSFENCE_PAGES; i++) begin
      if (world.map_leaf(ansfence_host, null, ANSFENCE_HOST_VA + ansfence_offset(i), 0,
                         make_pte(44'h00_0A10_0000 + 44'(i), PTE_LEAF_ALL)) == 0)
        $fatal(1, "ansfence: host page %0d clashes", i);
      ansfence_host_leaf.push_back(ansfence_newest_leaf());
      if (world.map_leaf(ansfence_guest, ansfence_vm, ANSFENCE_GUEST_VA + ansfence_offset(i), 0,
                         make_pte(44'((ANSFENCE_GPA + 56'(ansfence_offset(i))) >> 12), PTE_LEAF_ALL)) == 0)
        $fatal(1, "ansfence: guest page %0d clashes", i);
      ansfence_vs_leaf.push_back(ansfence_newest_leaf());
    end
  endfunction

  // Another frame or another guest physical page, or invalid while valid
  function automatic void ansfence_change(leaf_rec_t leaf, bit invalidate);
    bit [63:0] value;
    value = mem.read(leaf.addr);
    if (invalidate && value[0]) begin
      value &= ~PTE_V;
    end else if (leaf.scope.space == SPACE_VS) begin
      bit [63:0] spare;
      spare = 64'(ANSFENCE_GPA) + ansfence_offset(ANSFENCE_PAGES + $urandom_range(ANSFENCE_SPARES - 1));
      if (spare >> 12 == 64'(value[53:10])) spare = 64'(ANSFENCE_GPA) + ansfence_offset(ANSFENCE_PAGES);
      if (spare >> 12 == 64'(value[53:10])) spare = 64'(ANSFENCE_GPA) + ansfence_offset(ANSFENCE_PAGES + 1);
      value = make_pte(44'(spare >> 12), PTE_LEAF_ALL);
    end else begin
      ansfence_frame++;
      value = make_pte(ansfence_frame, PTE_LEAF_ALL);
    end
    mem.write(leaf.addr, value, leaf.scope);
  endfunction

  // A fence that covers a write to the leaf
  function automatic fence_t ansfence_cover(leaf_rec_t leaf, int scope, bit name_space);
    case (leaf.scope.space)
      SPACE_S1:
        case (scope)
          ANSFENCE_BY_ADDRESS:
            return make_fence(FENCE_SFENCE_VMA, 1, leaf.scope.base, name_space, leaf.scope.asid, 0, 0);
          ANSFENCE_BY_SPACE: return make_fence(FENCE_SFENCE_VMA, 0, 0, 1, leaf.scope.asid, 0, 0);
          default: return make_fence(FENCE_SFENCE_VMA, 0, 0, 0, 0, 0, 0);
        endcase
      SPACE_VS:
        case (scope)
          ANSFENCE_BY_ADDRESS:
            return make_fence(FENCE_HFENCE_VVMA, 1, leaf.scope.base, name_space, leaf.scope.asid, 1,
                              leaf.scope.vmid);
          ANSFENCE_BY_SPACE:
            return make_fence(FENCE_HFENCE_VVMA, 0, 0, 1, leaf.scope.asid, 1, leaf.scope.vmid);
          default: return make_fence(FENCE_HFENCE_VVMA, 0, 0, 0, 0, 1, leaf.scope.vmid);
        endcase
      default:
        case (scope)
          ANSFENCE_BY_ADDRESS:
            return make_fence(FENCE_HFENCE_GVMA, 1, leaf.scope.base, 0, 0, name_space, leaf.scope.vmid);
          ANSFENCE_BY_SPACE: return make_fence(FENCE_HFENCE_GVMA, 0, 0, 0, 0, 1, leaf.scope.vmid);
          default: return make_fence(FENCE_HFENCE_GVMA, 0, 0, 0, 0, 0, 0);
        endcase
    endcase
  endfunction

  // A fence of the same scope that covers nothing of the leaf's translation:
  // another page, another ASID or VMID, or the other virtualization mode
  function automatic fence_t ansfence_miss(leaf_rec_t leaf, int scope, bit with_address);
    bit [63:0] other_page;
    other_page = leaf.scope.base + (64'(NUM_BANKS) << 12);
    case (leaf.scope.space)
      SPACE_S1:
        case (scope)
          ANSFENCE_BY_ADDRESS: return make_fence(FENCE_SFENCE_VMA, 1, other_page, 1, leaf.scope.asid, 0, 0);
          ANSFENCE_BY_SPACE:
            return make_fence(FENCE_SFENCE_VMA, with_address, leaf.scope.base, 1, ANSFENCE_OTHER_ASID, 0, 0);
          default: return make_fence(FENCE_HFENCE_VVMA, 0, 0, 0, 0, 1, ANSFENCE_VMID);
        endcase
      SPACE_VS:
        case (scope)
          ANSFENCE_BY_ADDRESS:
            return make_fence(FENCE_HFENCE_VVMA, 1, other_page, 1, leaf.scope.asid, 1, leaf.scope.vmid);
          ANSFENCE_BY_SPACE:
            return make_fence(FENCE_HFENCE_VVMA, with_address, leaf.scope.base, 1, ANSFENCE_OTHER_ASID, 1,
                              leaf.scope.vmid);
          default: return make_fence(FENCE_SFENCE_VMA, 0, 0, 0, 0, 0, 0);
        endcase
      default:
        case (scope)
          ANSFENCE_BY_ADDRESS:
            return make_fence(FENCE_HFENCE_GVMA, 1, leaf.scope.base, 0, 0, 1, ANSFENCE_OTHER_VMID);
          ANSFENCE_BY_SPACE: return make_fence(FENCE_SFENCE_VMA, 0, 0, 0, 0, 0, 0);
          default: return make_fence(FENCE_HFENCE_GVMA, 0, 0, 0, 0, 1, ANSFENCE_OTHER_VMID);
        endcase
    endcase
  endfunction

  // The model must allow the new answer alone to a lookup accepted after the fence
  function automatic void ansfence_check_model(string label, lookup_req_t request, lookup_rsp_t old_rsp,
                                               longint unsigned done);
    model_rsp_t legal[$];
    model_rsp_t now;
    bit old_legal;
    bit new_legal;
    now = sb.model.translate(request);
    sb.model.legal_answers(request, done + 1, done + 1, legal);
    old_legal = 0;
    new_legal = 0;
    foreach (legal[i]) begin
      if (legal[i].rsp == old_rsp) old_legal = 1;
      if (legal[i].rsp == now.rsp) new_legal = 1;
    end
    sb.check(new_legal && (!old_legal || old_rsp == now.rsp),
             $sformatf("%s: after the fence the model allows the new answer %0d and the old one %0d", label,
                       new_legal, old_legal));
  endfunction

  function automatic int ansfence_open_lookups(ctx_t ctx, bit [63:0] vaddr);
    int count;
    longint unsigned key;
    key = page_key(ctx, vaddr);
    count = 0;
    foreach (sb.pending[port, tag])
      if (sb.pending[port][tag].valid && page_key(sb.pending[port][tag].request.ctx,
                                                  sb.pending[port][tag].request.vaddr) == key)
        count++;
    return count;
  endfunction

  task automatic ansfence_wait_page(string label, ctx_t ctx, bit [63:0] vaddr, int limit);
    int waited;
    waited = 0;
    while (ansfence_open_lookups(ctx, vaddr) != 0 && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (ansfence_open_lookups(ctx, vaddr) != 0) begin
      sb.report_missing(cycle);
      sb.fail($sformatf("%s: lookups of %h not answered within %0d cycles", label, vaddr, limit));
    end
  endtask

  task automatic ansfence_wait_read(string label, bit [52:0] word, int limit, output bit seen);
    int waited;
    waited = 0;
    while (!axi.delivered.exists(word) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    seen = axi.delivered.exists(word);
    if (!seen) sb.fail($sformatf("%s: the walk never read %h", label, {word, 3'b000}));
  endtask

  function automatic void ansfence_hammer(lookup_req_t request, int ports[$]);
    foreach (ports[i])
      if (agents[ports[i]].items.num() == 0 && agents[ports[i]].busy < 3) begin
        lookup_req_t item;
        item = request;
        item.vaddr[11:0] = 12'($urandom);
        item.access = ports[i] % 2 ? ACCESS_FETCH : ACCESS_LOAD;
        send(ports[i], item);
      end
  endfunction

  // SWEEP
  // Six fence kinds, each covering and not covering the page, at every
  // offset of 0 to 20 cycles from the walk's read of its last PTE. The last
  // PTE is the first-stage leaf at V=0 and the final G-stage leaf in a guest.
  string ansfence_kind_name[6] = '{"SFENCE.VMA address", "SFENCE.VMA ASID", "SFENCE.VMA all",
                                   "HFENCE.GVMA address", "HFENCE.GVMA all", "HFENCE.VVMA address"};
  int    ansfence_states[6][4];
  int    ansfence_rewalks[6];
  int    ansfence_drops[6];

  task automatic ansfence_sweep_round(int kind, bit covering, int offset, int index, int page);
    leaf_rec_t changed;
    leaf_rec_t last;
    ctx_t ctx;
    bit [63:0] vaddr;
    int scope;
    int port;
    int core;
    int walks_before;
    int walks;
    int hammer_ports[$];
    bit seen;
    bit answered;
    longint unsigned read_cycle;
    longint unsigned mark;
    longint unsigned broadcast;
    longint unsigned done;
    lookup_req_t request;
    lookup_rsp_t old_rsp;
    fence_t item;
    string label;
    int state;
    label = $sformatf("ansfence_sweep %s %s offset %0d", ansfence_kind_name[kind],
                      covering ? "covering" : "other", offset);
    if (kind < 3) begin
      ctx = ansfence_host;
      vaddr = ANSFENCE_HOST_VA + ansfence_offset(page);
      changed = ansfence_host_leaf[page];
      last = changed;
    end else begin
      ctx = ansfence_guest;
      vaddr = ANSFENCE_GUEST_VA + ansfence_offset(page);
      changed = kind == 5 ? ansfence_vs_leaf[page] : ansfence_g_leaf[page];
      last = ansfence_g_leaf[page];
    end
    scope = kind == 2 || kind == 4 ? ANSFENCE_EVERY : kind == 1 ? ANSFENCE_BY_SPACE : ANSFENCE_BY_ADDRESS;
    port = 2 * (index % NUM_CORES);
    core = (index + 3) % NUM_CORES;
    hammer_ports = '{port + 1, (port + 4) % NUM_PORTS, (port + 9) % NUM_PORTS};
    request = make_req(ctx, vaddr + 64'h28, ACCESS_LOAD);
    old_rsp = sb.model.translate(request).rsp;
    walks_before = walk_monitor().walks_of(ctx, vaddr);
    axi.delivered.delete();
    ansfence_watch(vaddr);

    // Miss, then the change and the fence once the walk has its last PTE
    send(port, request);
    ansfence_wait_read(label, last.addr[55:3], 3000, seen);
    if (!seen) begin
      drain(5000);
      return;
    end
    read_cycle = axi.delivered[last.addr[55:3]];
    wait_until_cycle(read_cycle + longint'(offset));
    if (covering) begin
      ansfence_change(changed, index % 3 == 2);
      item = ansfence_cover(changed, scope, index % 2 == 0);
    end else begin
      item = ansfence_miss(changed, scope, index % 2 == 0);
    end
    mark = ansfence_clock;
    void'(fencers[core].items.try_put(item));

    // Other ports keep looking the page up across the acknowledge of a covering fence
    answered = 0;
    walks = 0;
    while (!fencers[core].idle() || (covering && cycle <= fencers[core].done_cycles[$] + 8)) begin
      if (covering) ansfence_hammer(request, hammer_ports);
      if (!answered && agents[port].busy == 0 && agents[port].idle()) begin
        answered = 1;
        walks = walk_monitor().walks_of(ctx, vaddr) - walks_before;
      end
      @(negedge clk);
      if (cycle > read_cycle + 3000) break;
    end
    sb.check(fencers[core].idle(), $sformatf("%s: fence not done", label));
    done = fencers[core].done_cycles[$];
    ansfence_wait_page(label, ctx, vaddr, 5000);
    if (!answered) walks = walk_monitor().walks_of(ctx, vaddr) - walks_before;
    wait_cycles(4);
    broadcast = ansfence_broadcast_of(item, mark);
    state = ansfence_state(broadcast);

    if (covering) begin
      ansfence_check_model(label, request, old_rsp, done);
      ansfence_states[kind][state]++;
      if (ansfence_dropped != 0) ansfence_drops[kind]++;
      if (walks > 1) ansfence_rewalks[kind]++;
      // A covering broadcast that finds the answer on offer drops its fill
      if (state == ANSFENCE_ON_OFFER)
        sb.check(ansfence_first_dropped,
                 $sformatf("%s: broadcast while the answer was on offer, fill reports %0d dropped %0d kept",
                           label, ansfence_dropped, ansfence_kept));
    end else begin
      // A broadcast that covers nothing neither drops the fill nor walks again
      sb.check(walks == 1 && ansfence_dropped == 0,
               $sformatf("%s: %0d walks and %0d dropped fills for one miss (broadcast state %0d)", label, walks,
                         ansfence_dropped, state));
    end
    $display("%s: fence %0d cycles after the last read, broadcast state %0d, %0d walks, fill reports %0d dropped %0d kept",
             label, int'(fencers[core].issue_cycle) - int'(read_cycle), state, walks, ansfence_dropped,
             ansfence_kept);

    // Every port after the fence
    touch(ctx, vaddr);
    ansfence_wait_page(label, ctx, vaddr, 5000);
    ansfence_watching = 0;
  endtask

  task automatic test_ansfence_sweep();
    int host_page;
    int guest_page;
    int index;
    ansfence_world();
    enforce_walks();
    axi.latency = 20;
    axi.jitter = 0;
    no_answer_cycles = 5000;
    reset_block(5);
    host_page = 0;
    guest_page = 0;
    index = 0;
    for (int kind = 0; kind < 6; kind++)
      for (int covering = 1; covering >= 0; covering--)
        for (int offset = 0; offset < ANSFENCE_OFFSETS; offset++) begin
          if (kind < 3) ansfence_sweep_round(kind, 1'(covering), offset, index, host_page++);
          else ansfence_sweep_round(kind, 1'(covering), offset, index, guest_page++);
          index++;
        end
    wait_fences(2000);
    drain(5000);

    // The offsets must reach the answer before its fill and after it
    for (int kind = 0; kind < 6; kind++) begin
      $display("ansfence_sweep %s: covering broadcasts before the offer %0d, on offer %0d, taken %0d, after the fill %0d; %0d dropped fills, %0d walked again",
               ansfence_kind_name[kind], ansfence_states[kind][0], ansfence_states[kind][1],
               ansfence_states[kind][2], ansfence_states[kind][3], ansfence_drops[kind], ansfence_rewalks[kind]);
      sb.check(ansfence_drops[kind] != 0 && ansfence_states[kind][ANSFENCE_FILLED] != 0,
               $sformatf("ansfence_sweep %s: offsets did not span the fill (%0d dropped fills, %0d after it)",
                         ansfence_kind_name[kind], ansfence_drops[kind], ansfence_states[kind][ANSFENCE_FILLED]));
    end
    check_walks("ansfence_sweep", 0);
  endtask

  // HELD ANSWER
  // Cores 1 to 3 keep bank 0 busy with L2 hits of their own context. A
  // page of bank 0 misses on four ports, cores 1 to 6 keep a fence queued
  // that covers nothing of it, and core 0 changes its leaf and raises a
  // covering fence at a delay that moves from round to round.
  int ansfence_held_states[4];
  int ansfence_held_busy_offers;   // rounds with a broadcast while the answer was on offer
  int ansfence_held_longest;

  function automatic bit [63:0] ansfence_hit_page(int i);
    return ANSFENCE_HIT_VA + (64'(NUM_BANKS * i) << 12);
  endfunction

  function automatic void ansfence_feed_others(int round, bit [63:0] vaddr);
    for (int core = 1; core < NUM_CORES - 1; core++)
      if (fencers[core].idle())
        case ($urandom_range(2))
          0: void'(fencers[core].items.try_put(make_fence(FENCE_HFENCE_GVMA, 0, 0, 0, 0, 0, 0)));
          1: void'(fencers[core].items.try_put(make_fence(FENCE_SFENCE_VMA, 1,
                                                          vaddr + (64'(NUM_BANKS * (1 + $urandom_range(7))) << 12),
                                                          1'($urandom), ANSFENCE_ASID, 0, 0)));
          default: void'(fencers[core].items.try_put(make_fence(FENCE_SFENCE_VMA, 1, vaddr, 1,
                                                                ANSFENCE_OTHER_ASID, 0, 0)));
        endcase
  endfunction

  task automatic ansfence_held_round(int round);
    leaf_rec_t leaf;
    bit [63:0] vaddr;
    lookup_req_t request;
    lookup_rsp_t old_rsp;
    fence_t item;
    longint unsigned read_cycle;
    longint unsigned mark;
    longint unsigned broadcast;
    longint unsigned done;
    int delay;
    int waiters[$];
    int state;
    int others;
    bit seen;
    string label;
    label = $sformatf("ansfence_held round %0d", round);
    leaf = ansfence_host_leaf[NUM_BANKS * round];
    vaddr = leaf.scope.base;
    delay = round % 16;
    request = make_req(ansfence_host, vaddr + 64'h40, ACCESS_LOAD);
    old_rsp = sb.model.translate(request).rsp;
    axi.delivered.delete();
    ansfence_watch(vaddr);

    // Four waiters on two cores, while the other fences run
    waiters = '{0, 1, 2 * (1 + round % 6), 2 * (1 + (round + 3) % 6) + 1};
    foreach (waiters[i]) begin
      lookup_req_t waiter;
      waiter = request;
      waiter.access = waiters[i] % 2 ? ACCESS_FETCH : ACCESS_LOAD;
      send(waiters[i], waiter);
    end
    seen = 0;
    for (int waited = 0; waited < 3000 && !seen; waited++) begin
      ansfence_feed_others(round, vaddr);
      @(negedge clk);
      seen = axi.delivered.exists(leaf.addr[55:3]);
    end
    if (!seen) begin
      sb.fail($sformatf("%s: the walk never read %h", label, leaf.addr));
      ansfence_wait_page(label, ansfence_host, vaddr, 5000);
      return;
    end
    read_cycle = axi.delivered[leaf.addr[55:3]];
    while (cycle < read_cycle + longint'(delay)) begin
      ansfence_feed_others(round, vaddr);
      @(negedge clk);
    end

    // The covering fence, queued behind the others
    ansfence_change(leaf, round % 3 == 2);
    case (round % 4)
      0: item = ansfence_cover(leaf, ANSFENCE_BY_ADDRESS, 1);
      1: item = ansfence_cover(leaf, ANSFENCE_BY_ADDRESS, 0);
      2: item = ansfence_cover(leaf, ANSFENCE_BY_SPACE, 1);
      default: item = ansfence_cover(leaf, ANSFENCE_EVERY, 0);
    endcase
    mark = ansfence_clock;
    void'(fencers[0].items.try_put(item));
    for (int waited = 0; waited < 4000 && !fencers[0].idle(); waited++) begin
      ansfence_feed_others(round, vaddr);
      @(negedge clk);
    end
    sb.check(fencers[0].idle(), $sformatf("%s: covering fence not done", label));
    done = fencers[0].done_cycles[$];
    ansfence_check_model(label, request, old_rsp, done);

    // Every port after the fence
    touch(ansfence_host, vaddr);
    ansfence_wait_page(label, ansfence_host, vaddr, 5000);
    wait_cycles(4);
    broadcast = ansfence_broadcast_of(item, mark);
    state = ansfence_state(broadcast);
    ansfence_held_states[state]++;
    others = ansfence_offer == NEVER ? 0 :
             ansfence_broadcasts_between(ansfence_offer, ansfence_take == NEVER ? ansfence_clock : ansfence_take);
    if (others != 0) ansfence_held_busy_offers++;
    if (ansfence_offer_longest > ansfence_held_longest) ansfence_held_longest = ansfence_offer_longest;
    if (state == ANSFENCE_ON_OFFER)
      sb.check(ansfence_first_dropped,
               $sformatf("%s: covering broadcast while the answer was on offer, fill reports %0d dropped %0d kept",
                         label, ansfence_dropped, ansfence_kept));
    $display("%s: covering fence %0d cycles after the last read, state %0d, longest offer %0d cycles, %0d broadcasts on offer, %0d from the read to the fill report, fill reports %0d dropped %0d kept",
             label, int'(fencers[0].issue_cycle) - int'(read_cycle), state, ansfence_offer_longest, others,
             ansfence_broadcasts_between(0, ansfence_fill), ansfence_dropped, ansfence_kept);
    ansfence_watching = 0;
  endtask

  task automatic test_ansfence_held();
    tb_traffic hit_traffic;
    ansfence_world();
    ansfence_hit = world.new_ctx(0, MODE_SV39, ANSFENCE_HIT_ASID, null);
    hit_traffic = new();
    for (int i = 0; i < ANSFENCE_HIT_PAGES; i++) begin
      void'(world.map_leaf(ansfence_hit, null, ansfence_hit_page(i), 0,
                           make_pte(44'h00_0A40_0000 + 44'(i), PTE_LEAF_ALL)));
      hit_traffic.add(ansfence_hit, ansfence_hit_page(i), 0);
    end
    hit_traffic.store_percent = 0;
    hit_traffic.amo_percent = 0;
    hit_traffic.attribute_percent = 0;
    hit_traffic.prefetch_percent = 0;
    hit_traffic.user_percent = 100;
    enforce_walks();
    walk_answer_checks = 1;
    axi.latency = 20;
    axi.jitter = 4;
    no_answer_cycles = 5000;
    reset_block(5);
    for (int i = 0; i < ANSFENCE_HIT_PAGES; i++)
      send(2 * (i % NUM_CORES), make_req(ansfence_hit, ansfence_hit_page(i), ACCESS_LOAD));
    drain(20000);

    // More hit ports let requests wait past the 127 cycles that the scheduler counts
    for (int port = 2; port < ANSFENCE_HIT_PORTS; port++) begin
      agents[port].traffic = hit_traffic;
      agents[port].budget = 1000000;
      agents[port].idle_percent = 0;
    end
    for (int round = 0; round < ANSFENCE_HELD_ROUNDS; round++) ansfence_held_round(round);
    for (int port = 2; port < ANSFENCE_HIT_PORTS; port++) agents[port].budget = 0;
    wait_fences(4000);
    drain(20000);

    $display("ansfence_held: covering broadcasts before the offer %0d, on offer %0d, taken %0d, after the fill %0d; %0d rounds with a broadcast on offer, longest offer %0d cycles",
             ansfence_held_states[0], ansfence_held_states[1], ansfence_held_states[2], ansfence_held_states[3],
             ansfence_held_busy_offers, ansfence_held_longest);
    sb.check(ansfence_held_busy_offers >= ANSFENCE_HELD_ROUNDS / 4,
             $sformatf("ansfence_held: only %0d of %0d rounds had a broadcast while the answer was on offer",
                       ansfence_held_busy_offers, ANSFENCE_HELD_ROUNDS));
    sb.check(ansfence_held_states[ANSFENCE_BEFORE_OFFER] != 0 &&
             ansfence_held_states[ANSFENCE_ON_OFFER] + ansfence_held_states[ANSFENCE_TAKEN] != 0 &&
             ansfence_held_states[ANSFENCE_FILLED] != 0,
             "ansfence_held: the covering broadcasts did not reach the answer before, while and after it was held");
    check_walks("ansfence_held", 0);
  endtask

  // RANDOM
  // Every port looks up a few pages of a V=0 and a guest context while the
  // cores change leaves of them, each change followed by a covering fence of
  // a random kind, and raise fences that cover nothing among them. Memory
  // holds back its address and data channels.
  int ansfence_random_changes;
  int ansfence_random_others;

  // Cores 0 to 3 only, and wide fences now and then, because every covering
  // fence restarts a walk and a dense stream of them would starve the nested
  // walks, as the privileged specification allows
  function automatic void ansfence_random_fences(ref int gap[NUM_CORES]);
    for (int core = 0; core < ANSFENCE_RANDOM_CORES; core++) begin
      leaf_rec_t leaf;
      int page;
      int pick;
      int scope;
      if (!fencers[core].idle()) continue;
      if (gap[core] > 0) begin
        gap[core]--;
        continue;
      end
      gap[core] = $urandom_range(450, 150);
      page = $urandom_range(ANSFENCE_RANDOM_PAGES - 1);
      pick = $urandom_range(2);
      leaf = pick == 0 ? ansfence_host_leaf[page] : pick == 1 ? ansfence_vs_leaf[page] : ansfence_g_leaf[page];
      pick = $urandom_range(9);
      scope = pick < 8 ? ANSFENCE_BY_ADDRESS : pick == 8 ? ANSFENCE_BY_SPACE : ANSFENCE_EVERY;
      if ($urandom_range(99) < 60) begin
        ansfence_change(leaf, $urandom_range(3) == 0);
        void'(fencers[core].items.try_put(ansfence_cover(leaf, scope, 1'($urandom))));
        ansfence_random_changes++;
      end else begin
        void'(fencers[core].items.try_put(ansfence_miss(leaf, scope, 1'($urandom))));
        ansfence_random_others++;
      end
    end
  endfunction

  task automatic test_ansfence_random();
    tb_traffic pages;
    int gap[NUM_CORES];
    int answers_before;
    int waited;
    ansfence_world();
    pages = new();
    for (int i = 0; i < ANSFENCE_RANDOM_PAGES; i++) begin
      pages.add(ansfence_host, ANSFENCE_HOST_VA + ansfence_offset(i), 0);
      pages.add(ansfence_guest, ANSFENCE_GUEST_VA + ansfence_offset(i), 0);
    end
    pages.user_percent = 70;
    enforce_walks();
    walk_answer_checks = 1;
    axi.latency = 10;
    axi.jitter = 20;
    axi.ar_ready_percent = 40;
    axi.r_valid_percent = 50;
    axi.out_of_order = 1;
    no_answer_cycles = 10000;
    reset_block(5);
    answers_before = sb.answers;
    foreach (agents[p]) begin
      agents[p].traffic = pages;
      agents[p].budget = 1000000;
      agents[p].idle_percent = 60 + 10 * (p % 4);
    end
    foreach (gap[c]) gap[c] = $urandom_range(60);
    waited = 0;
    while ((ansfence_random_changes < ANSFENCE_RANDOM_CHANGES ||
            sb.answers - answers_before < NUM_PORTS * ANSFENCE_RANDOM_LOOKUPS) && waited < 200000) begin
      ansfence_random_fences(gap);
      @(negedge clk);
      waited++;
    end
    foreach (agents[p]) agents[p].budget = 0;
    drain(10000);
    wait_fences(4000);
    drain(10000);

    // Every change has been fenced, so each page now has one answer, the newest
    for (int i = 0; i < ANSFENCE_RANDOM_PAGES; i++) begin
      touch(ansfence_host, ANSFENCE_HOST_VA + ansfence_offset(i));
      touch(ansfence_guest, ANSFENCE_GUEST_VA + ansfence_offset(i));
      drain(10000);
    end
    for (int i = 0; i < ANSFENCE_RANDOM_PAGES; i++) begin
      model_rsp_t legal[$];
      sb.model.legal_answers(make_req(ansfence_host, ANSFENCE_HOST_VA + ansfence_offset(i), ACCESS_LOAD), cycle,
                             cycle, legal);
      sb.check(legal.size() == 1, $sformatf("ansfence_random: host page %0d has %0d legal answers after the fences",
                                            i, legal.size()));
      sb.model.legal_answers(make_req(ansfence_guest, ANSFENCE_GUEST_VA + ansfence_offset(i), ACCESS_LOAD), cycle,
                             cycle, legal);
      sb.check(legal.size() == 1, $sformatf("ansfence_random: guest page %0d has %0d legal answers after the fences",
                                            i, legal.size()));
    end
    sb.check(sb.answers - answers_before >= NUM_PORTS * ANSFENCE_RANDOM_LOOKUPS,
             $sformatf("ansfence_random: %0d answers, at least %0d needed", sb.answers - answers_before,
                       NUM_PORTS * ANSFENCE_RANDOM_LOOKUPS));
    sb.check(ansfence_random_changes >= ANSFENCE_RANDOM_CHANGES,
             $sformatf("ansfence_random: %0d changed leaves, at least %0d needed", ansfence_random_changes,
                       ANSFENCE_RANDOM_CHANGES));
    $display("ansfence_random: %0d answers, %0d changed leaves with covering fences, %0d other fences, %0d reads, %0d cycles",
             sb.answers - answers_before, ansfence_random_changes, ansfence_random_others, axi.ar_count, waited);
    check_walks("ansfence_random", 0);
  endtask
