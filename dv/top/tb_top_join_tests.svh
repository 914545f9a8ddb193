  // JOIN LEDGER
  // Follows each page of the join tests through the tracker's intake, its
  // decision two cycles later, walk requests, answers taken, fill reports and
  // broadcasts. A miss earns its page a walk only where the interface
  // specification (Where requests meet) lets it walk: the first miss of an
  // idle page, a miss decided after a written fill report, or a miss decided
  // from the take on while the pending queue holds a miss. A dropped fill or
  // a broadcast that may cover the page adds one more.
  typedef enum int {
    JOIN_IDLE,
    JOIN_WAIT,    // a miss earned a walk that has not started
    JOIN_WALK,    // walking, done or on offer
    JOIN_TAKEN,   // taken, no written fill report yet
    JOIN_FILLED   // written fill report, late waiters may be offered again
  } join_state_e;

  typedef enum int {
    PHASE_QUEUED,
    PHASE_WALKING,
    PHASE_OFFER,
    PHASE_TAKE,
    PHASE_TAKEN,
    PHASE_FILLED,
    PHASE_REOFFER,
    PHASES
  } join_phase_e;

  typedef struct {
    join_state_e     state;
    int              entry;
    longint unsigned walk_cycle;
    longint unsigned take_cycle;
    longint unsigned fill_cycle;
    bit              offering;
    int              credits;
    int              excuses;
    int              walks;
    int              allowed;
    int              misses;
    int              late;
    bit              covered;
    bit [55:0]       leaf;
    ctx_t            ctx;
    bit [VPN_W-1:0]  vpn;
  } join_page_t;

  typedef struct {
    longint unsigned key;
    longint unsigned cycle;
  } join_miss_t;

  localparam int JOIN_NO_ENTRY = -1;

  bit              join_active;
  join_page_t      join_pages[longint unsigned];
  longint unsigned join_lines[bit [49:0]];  // page of each leaf PTE line
  int              join_line_reads[bit [49:0]];
  int              join_entry_page_valid[TRACKER_ENTRIES];
  longint unsigned join_entry_page[TRACKER_ENTRIES];
  join_miss_t      join_undecided[$];
  longint unsigned join_cycle;
  int              join_phase_count[PHASES];
  int              join_late_queued;  // decided after the take with a miss in the pending queue
  int              join_retakes;      // answers taken again for late waiters
  int              join_long_offers;  // answers on offer two cycles or more
  int              join_dropped;
  int              join_broadcasts;
  int              join_pending_cycles;
  int              join_rule_breaks;
  bit              join_offer_r;
  int              join_offer_entry_r;
  longint unsigned join_offer_start;
  longint unsigned join_accept[NUM_PORTS][TAGS];
  int              join_answer_bound;
  int              join_slowest;
  int              join_lookups;

  function automatic string join_phase_name(int phase);
    string names[PHASES];
    names = '{"queued", "walking", "on offer", "take cycle", "taken", "after fill report", "offered again"};
    return names[phase];
  endfunction

  // A page of the join tests and the host address of its leaf PTE
  function automatic void join_register(ctx_t ctx, bit [63:0] vaddr, bit [55:0] leaf);
    join_page_t page;
    longint unsigned key;
    key = walk_key(ctx_normalize(ctx), vaddr[PAGE_OFFSET_W +: VPN_W]);
    if (join_lines.exists(leaf[55:6])) $fatal(1, "join pages %h share a PTE line", vaddr);
    page.state = JOIN_IDLE;
    page.walk_cycle = 0;
    page.take_cycle = 0;
    page.fill_cycle = 0;
    page.offering = 0;
    page.credits = 0;
    page.excuses = 0;
    page.walks = 0;
    page.allowed = 0;
    page.misses = 0;
    page.late = 0;
    page.covered = 0;
    page.entry = JOIN_NO_ENTRY;
    page.leaf = leaf;
    page.ctx = ctx_normalize(ctx);
    page.vpn = vaddr[PAGE_OFFSET_W +: VPN_W];
    join_pages[key] = page;
    join_lines[leaf[55:6]] = key;
  endfunction

  function automatic void join_break(string message);
    join_rule_breaks++;
    sb.fail(message);
  endfunction

  function automatic void join_decide(longint unsigned key, bit pending_waits);
    join_phase_e phase;
    bit earns;
    earns = 0;
    case (join_pages[key].state)
      JOIN_IDLE: begin
        phase = PHASE_QUEUED;
        earns = 1;
      end
      JOIN_WAIT: phase = PHASE_QUEUED;
      JOIN_WALK: phase = join_pages[key].offering ? PHASE_OFFER : PHASE_WALKING;
      JOIN_TAKEN: begin
        phase = join_pages[key].take_cycle == join_cycle ? PHASE_TAKE : PHASE_TAKEN;
        if (pending_waits) begin
          earns = 1;
          join_late_queued++;
        end else begin
          join_pages[key].late++;
        end
      end
      default: begin
        phase = join_pages[key].offering ? PHASE_REOFFER : PHASE_FILLED;
        earns = !join_pages[key].offering;
      end
    endcase
    join_phase_count[phase]++;
    if (earns) begin
      join_pages[key].credits++;
      if (join_pages[key].state != JOIN_TAKEN) join_pages[key].state = JOIN_WAIT;
    end
  endfunction

  function automatic void join_walk(int entry, ctx_t ctx, bit [VPN_W-1:0] vpn);
    longint unsigned key;
    key = walk_key(ctx, vpn);
    join_entry_page_valid[entry] = 0;
    if (!join_pages.exists(key)) return;
    join_pages[key].walks++;
    if (join_pages[key].credits > 0) begin
      join_pages[key].credits--;
      join_pages[key].allowed++;
    end else if (join_pages[key].excuses > 0) begin
      join_pages[key].excuses--;
      join_pages[key].allowed++;
    end else begin
      join_break($sformatf("cycle %0d: page %h walked (entry %0d) with no miss that may walk since its walk in cycle %0d",
                           join_cycle, vpn, entry, join_pages[key].walk_cycle));
    end
    join_pages[key].state = JOIN_WALK;
    join_pages[key].entry = entry;
    join_pages[key].walk_cycle = join_cycle;
    join_pages[key].offering = 0;
    join_pages[key].late = 0;
    join_entry_page_valid[entry] = 1;
    join_entry_page[entry] = key;
  endfunction

  // Answers on offer and taken, with the offer's first cycle
  function automatic void join_offer(bit valid, bit taken, int entry);
    longint unsigned key;
    bit fresh;
    fresh = valid && !(join_offer_r && join_offer_entry_r == entry);
    if (fresh) join_offer_start = join_cycle;
    join_offer_r = valid && !taken;
    join_offer_entry_r = entry;
    if (!valid || !join_entry_page_valid[entry]) return;
    key = join_entry_page[entry];
    if (join_pages[key].entry != entry) return;
    join_pages[key].offering = !taken;
    if (!taken) return;
    if (join_cycle - join_offer_start >= 1) join_long_offers++;
    if (join_pages[key].state == JOIN_WALK) begin
      join_pages[key].state = JOIN_TAKEN;
      join_pages[key].take_cycle = join_cycle;
    end else begin
      join_retakes++;
      if (join_pages[key].state == JOIN_FILLED) begin
        join_pages[key].state = JOIN_TAKEN;
        join_pages[key].take_cycle = join_cycle;
      end
    end
  endfunction

  function automatic void join_fill_report(int entry, bit dropped);
    longint unsigned key;
    if (!join_entry_page_valid[entry]) return;
    key = join_entry_page[entry];
    if (join_pages[key].entry != entry) return;
    if (dropped) begin
      join_dropped++;
      join_pages[key].excuses++;
      join_pages[key].covered = 1;
      if (join_pages[key].state != JOIN_WAIT) join_pages[key].state = JOIN_WALK;
      return;
    end
    if (join_pages[key].state == JOIN_TAKEN) begin
      join_pages[key].state = JOIN_FILLED;
      join_pages[key].fill_cycle = join_cycle;
    end
  endfunction

  function automatic void join_broadcast(fence_t fence);
    join_broadcasts++;
    // A freed entry needs no excuse, only one that may still walk or be offered
    foreach (join_pages[key])
      if ((join_pages[key].state inside {JOIN_WAIT, JOIN_WALK, JOIN_TAKEN} ||
           (join_pages[key].state == JOIN_FILLED && join_pages[key].late != 0)) &&
          walk_may_cover(fence, join_pages[key].ctx, join_pages[key].vpn)) begin
        join_pages[key].excuses++;
        join_pages[key].covered = 1;
      end
  endfunction

  function automatic void join_read(bit [55:0] addr);
    if (join_lines.exists(addr[55:6])) begin
      if (join_line_reads.exists(addr[55:6])) join_line_reads[addr[55:6]]++;
      else join_line_reads[addr[55:6]] = 1;
    end
  endfunction

  // Every answer within the test's bound
  function automatic void join_answers();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (answer_valid[p]) begin
        int latency;
        latency = int'(cycle - join_accept[p][answer[p].tag]);
        if (latency > join_slowest) join_slowest = latency;
        if (latency > join_answer_bound)
          sb.fail($sformatf("cycle %0d: port %0d tag %0d answered %0d cycles after acceptance, bound %0d",
                            cycle, p, answer[p].tag, latency, join_answer_bound));
      end
      if (lookup_valid[p] && lookup_ready[p]) begin
        join_accept[p][lookup[p].tag] = cycle;
        join_lookups++;
      end
    end
  endfunction

  // Events of a cycle in this order: fill reports, answers, broadcasts,
  // decisions, walks, intake, reads. A fill report or a take in a miss's
  // decision cycle counts before the decision.
`ifndef GATE_NETLIST
  always @(posedge clk) begin
    if (!rst_n || !join_active) begin
      join_undecided.delete();
      join_offer_r = 0;
    end else begin
      bit pending_waits;
      join_cycle = cycle;
      join_answers();
      pending_waits = !dut.u_miss_tracker.pending_empty;
      if (pending_waits) join_pending_cycles++;
      for (int b = 0; b < NUM_BANKS; b++)
        if (dut.fill_report_valid[b]) join_fill_report(int'(dut.fill_report[b].entry), dut.fill_report[b].dropped);
      join_offer(dut.walk_ans_valid, dut.walk_ans_valid && dut.walk_ans_ready, int'(dut.walk_ans.entry));
      if (dut.inv_valid) join_broadcast(dut.inv.fence);
      while (join_undecided.size() != 0 && join_undecided[0].cycle + DECIDE_CYCLES <= join_cycle) begin
        join_miss_t item;
        item = join_undecided.pop_front();
        join_decide(item.key, pending_waits);
      end
      if (dut.walk_req_valid && dut.walk_req_ready)
        join_walk(int'(dut.walk_req.entry), dut.walk_req.ctx, dut.walk_req.vpn);
      for (int b = 0; b < NUM_BANKS; b++)
        if (dut.bank_miss_valid[b] && dut.bank_miss_ready[b]) begin
          longint unsigned key;
          key = walk_key(dut.bank_miss[b].miss.ctx, dut.bank_miss[b].miss.vpn);
          if (join_pages.exists(key)) begin
            join_pages[key].misses++;
            join_undecided.push_back('{key: key, cycle: join_cycle});
          end
        end
      if (axi_arvalid && axi_arready) join_read(axi_araddr);
    end
  end
`endif

  // Walks and leaf reads of every page against what its misses allow
  function automatic void join_close(string name, bit exact_reads);
    int walked_once;
    int walked_more;
    int reads_checked;
    walked_once = 0;
    walked_more = 0;
    reads_checked = 0;
    foreach (join_pages[key]) begin
      int reads;
      if (join_pages[key].misses == 0) continue;
      reads = join_line_reads.exists(join_pages[key].leaf[55:6]) ? join_line_reads[join_pages[key].leaf[55:6]] : 0;
      sb.check(join_pages[key].walks >= 1,
               $sformatf("%s: page %h had %0d misses at the tracker and no walk", name, join_pages[key].vpn,
                         join_pages[key].misses));
      if (join_pages[key].walks == 1) walked_once++;
      else walked_more++;
      // Each walk reads the leaf PTE once from memory, since the walk cache keeps no leaves
      if (exact_reads && !join_pages[key].covered) begin
        reads_checked++;
        sb.check(reads == join_pages[key].walks,
                 $sformatf("%s: page %h: %0d reads of its leaf PTE at the AXI port for %0d walks", name,
                           join_pages[key].vpn, reads, join_pages[key].walks));
      end else begin
        sb.check(reads >= join_pages[key].walks,
                 $sformatf("%s: page %h: %0d reads of its leaf PTE at the AXI port for %0d walks", name,
                           join_pages[key].vpn, reads, join_pages[key].walks));
      end
    end
    $display("%s: %0d pages walked once, %0d walked again as allowed, %0d read counts checked exactly", name,
             walked_once, walked_more, reads_checked);
    $display("%s: misses decided by phase: %s", name, join_phase_summary());
    $display("%s: %0d late misses queued, %0d answers taken again, %0d offers of two cycles or more, %0d dropped fills, %0d broadcasts, %0d cycles with the pending queue in use",
             name, join_late_queued, join_retakes, join_long_offers, join_dropped, join_broadcasts,
             join_pending_cycles);
    $display("%s: %0d lookups accepted, slowest answer %0d cycles (bound %0d), %0d walk rule breaks", name,
             join_lookups, join_slowest, join_answer_bound, join_rule_breaks);
  endfunction

  function automatic string join_phase_summary();
    string text;
    text = "";
    for (int phase = 0; phase < PHASES; phase++)
      text = {text, $sformatf("%s%s %0d", phase ? ", " : "", join_phase_name(phase), join_phase_count[phase])};
    return text;
  endfunction

  function automatic void join_require(string name, string what, int seen, int least);
    sb.check(seen >= least, $sformatf("%s: %0d %s, at least %0d needed", name, seen, what, least));
  endfunction

  // SHARED STIMULUS
  localparam bit [63:0] JOIN_HIT_VA = 64'h0000_0000_6000_0000;
  localparam bit [63:0] JOIN_COLD_VA = 64'h0000_0000_7000_0000;
  localparam int JOIN_HIT_PAGES = 96;  // per bank, twice an L1, so loads go on to the bank

  ctx_t      join_ctx;
  ctx_t      join_guest_ctx;
  tb_vm      join_vm;
  tb_traffic join_hit_traffic[NUM_BANKS];
  int        join_cold_next;

  // Cold pages get a leaf PTE line each: VPN 8k + bank
  function automatic bit [63:0] join_cold_page(int bank);
    bit [63:0] vaddr;
    vaddr = JOIN_COLD_VA + (64'(8 * join_cold_next + bank) << 12);
    join_cold_next++;
    return vaddr;
  endfunction

  function automatic bit [63:0] join_new_page(bit guest, int bank);
    bit [63:0] vaddr;
    bit [55:0] leaf;
    ctx_t ctx;
    ctx = guest ? join_guest_ctx : join_ctx;
    vaddr = join_cold_page(bank);
    if (guest) begin
      bit [55:0] gpa;
      gpa = 56'h0000_1000_0000 + 56'(vaddr[27:12]) * 4096;
      leaf = world.map_leaf(ctx, join_vm, vaddr, 0, make_pte(44'(gpa >> 12), PTE_LEAF_ALL));
    end else begin
      leaf = world.map_leaf(ctx, null, vaddr, 0, make_pte(44'h00_0500_0000 + 44'(vaddr >> 12), PTE_LEAF_ALL));
    end
    if (leaf == 0) $fatal(1, "join page %h clashes", vaddr);
    join_register(ctx, vaddr, leaf);
    return vaddr;
  endfunction

  // A V=0 space and a guest whose G stage maps its data with one 1 GiB
  // leaf, and L2-hit pages of each bank, looked up once
  task automatic join_build();
    join_ctx = world.new_ctx(0, MODE_SV39, 16'h0201, null);
    join_vm = world.new_vm(MODE_SV39, 14'h061);
    join_guest_ctx = world.new_ctx(1, MODE_SV39, 16'h0202, join_vm);
    void'(world.map_g(join_vm, 56'h0000_0000_0000, 2, make_pte(44'h00_0080_0000, PTE_LEAF_ALL)));
    for (int b = 0; b < NUM_BANKS; b++) begin
      join_hit_traffic[b] = new();
      join_hit_traffic[b].store_percent = 0;
      join_hit_traffic[b].amo_percent = 0;
      join_hit_traffic[b].attribute_percent = 0;
      join_hit_traffic[b].prefetch_percent = 0;
      join_hit_traffic[b].user_percent = 100;
      join_hit_traffic[b].spread_pages = 1;
    end
    for (int i = 0; i < JOIN_HIT_PAGES * NUM_BANKS; i++) begin
      bit [63:0] vaddr;
      vaddr = JOIN_HIT_VA + (64'(i) << 12);
      void'(world.map_leaf(join_ctx, null, vaddr, 0, make_pte(44'h00_0400_0000 + 44'(i), PTE_LEAF_ALL)));
      join_hit_traffic[i % NUM_BANKS].add(join_ctx, vaddr, 0);
    end
    reset_block(5);
    for (int i = 0; i < JOIN_HIT_PAGES * NUM_BANKS; i++)
      send(2 * (i % NUM_CORES), make_req(join_ctx, JOIN_HIT_VA + (64'(i) << 12), ACCESS_LOAD));
    drain(40000);
    join_active = 1;
  endtask

  // L2 hits on one bank from the given ports, or none
  function automatic void join_load(int bank, bit ports[NUM_PORTS]);
    for (int p = 0; p < NUM_PORTS; p++) begin
      agents[p].traffic = join_hit_traffic[bank < 0 ? 0 : bank];
      agents[p].budget = (bank >= 0 && ports[p]) ? 1000000 : 0;
      agents[p].idle_percent = 0;
    end
  endfunction

  function automatic bit join_ports_idle(bit ports[NUM_PORTS]);
    for (int p = 0; p < NUM_PORTS; p++)
      if (ports[p] && (!agents[p].idle() || agents[p].busy != 0)) return 0;
    return 1;
  endfunction

  task automatic join_wait_ports(string name, bit ports[NUM_PORTS], int limit);
    int waited;
    waited = 0;
    while (!join_ports_idle(ports) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (!join_ports_idle(ports)) sb.fail($sformatf("%s: lookups not answered within %0d cycles", name, limit));
  endtask

  task automatic join_finish(string name);
    bit none[NUM_PORTS];
    none = '{default: 0};
    join_load(-1, none);
    wait_fences(4000);
    drain(20000);
    wait_cycles(50);
  endtask

  // JOIN_OFFER
  // Three to six ports of different cores, data and instruction ports, miss
  // one cold page. The first misses at once, and the others once the page's
  // walk has started, a base of 0 to 18 cycles in steps of 3 plus 0 to 12 cycles
  // later, so that their misses meet the walk running, done, on offer,
  // taken, and past its fill report. Memory latency changes from round to
  // round. In two rounds of three the other ports keep the home bank busy
  // with L2 hits, and two more cold pages of that bank are walked beside it,
  // so that their fills come just before the answer and hold it on offer.
  localparam int JOIN_OFFER_ROUNDS = 640;
  localparam int JOIN_OFFER_BOUND = 400;
  localparam int JOIN_OFFER_COMPANIONS = 2;

  task automatic join_wait_walk(ctx_t ctx, bit [63:0] vaddr, int limit);
    longint unsigned key;
    int waited;
    key = walk_key(ctx_normalize(ctx), vaddr[PAGE_OFFSET_W +: VPN_W]);
    waited = 0;
    while (join_pages[key].walks == 0 && waited < limit) begin
      @(negedge clk);
      waited++;
    end
  endtask

  task automatic test_join_offer();
    int latencies[5];
    latencies = '{2, 5, 9, 14, 24};
    join_answer_bound = JOIN_OFFER_BOUND;
    no_answer_cycles = 4 * JOIN_OFFER_BOUND;
    axi.jitter = 2;
    enforce_walks();
    join_build();
    for (int round = 0; round < JOIN_OFFER_ROUNDS; round++) begin
      bit [63:0] vaddr;
      bit guest;
      bit busy;
      int bank;
      int count;
      int base;
      int ports[$];
      int offsets[$];
      bit used[NUM_PORTS];
      bit loaders[NUM_PORTS];
      ctx_t ctx;
      bank = round % NUM_BANKS;
      guest = (round / NUM_BANKS) % 4 == 3;
      busy = round % 3 != 2;
      ctx = guest ? join_guest_ctx : join_ctx;
      vaddr = join_new_page(guest, bank);
      axi.latency = latencies[(round / NUM_BANKS) % 5];
      base = 3 * ((round / 20) % 7);
      count = 3 + round % 4;

      // Ports of distinct cores, alternating data and instruction
      used = '{default: 0};
      begin
        int core;
        core = $urandom_range(NUM_CORES - 1);
        for (int i = 0; i < count; i++) begin
          int port;
          port = 2 * ((core + i * 3) % NUM_CORES) + ((round + i) % 2);
          ports.push_back(port);
          used[port] = 1;
          offsets.push_back(i == 0 ? -1 : (round * 5 + i * 7 + $urandom_range(2)) % 13);
        end
      end
      loaders = '{default: 0};
      if (busy)
        for (int p = 0; p < NUM_PORTS; p++) loaders[p] = !used[p] && (p % 4 != round % 4);
      join_load(busy ? bank : -1, loaders);
      wait_cycles(busy ? 30 : 1);

      // Companion walks first, so that their fills come just ahead of the answer
      if (busy) begin
        for (int i = 0; i < JOIN_OFFER_COMPANIONS; i++) begin
          int port;
          port = 2 * ((ports[0] / 2 + 1 + i) % NUM_CORES) + (ports[0] % 2);
          if (!used[port]) send(port, make_req(join_ctx, join_new_page(0, bank), ACCESS_LOAD));
        end
        wait_cycles(round % 5);
      end
      send(ports[0], make_req(ctx, vaddr, ports[0] % 2 ? ACCESS_FETCH : ACCESS_LOAD));
      join_wait_walk(ctx, vaddr, JOIN_OFFER_BOUND);
      wait_cycles(base);
      for (int step = 0; step <= 12; step++) begin
        foreach (ports[i])
          if (offsets[i] == step)
            send(ports[i], make_req(ctx, vaddr + 64'($urandom_range(511)) * 8,
                                    ports[i] % 2 ? ACCESS_FETCH : access_e'($urandom_range(2))));
        @(negedge clk);
      end
      join_wait_ports("join_offer", used, 4 * JOIN_OFFER_BOUND);
      wait_cycles(20);
    end
    join_finish("join_offer");
    join_close("join_offer", 1);
    join_require("join_offer", "misses decided while the walk runs", join_phase_count[PHASE_WALKING], 100);
    join_require("join_offer", "misses decided while the answer is on offer", join_phase_count[PHASE_OFFER], 10);
    join_require("join_offer", "misses decided in the cycle the answer is taken", join_phase_count[PHASE_TAKE], 5);
    join_require("join_offer", "misses decided after the take", join_phase_count[PHASE_TAKEN], 20);
    join_require("join_offer", "answers taken again for late waiters", join_retakes, 20);
    join_require("join_offer", "answers on offer two cycles or more", join_long_offers, 20);
    sb.check(join_dropped == 0, $sformatf("join_offer: %0d fills dropped without a broadcast", join_dropped));
    check_walks("join_offer", JOIN_OFFER_ROUNDS / 2);
  endtask

  // JOIN_PENDING
  // Twelve ports miss four cold pages each, more than the tracker holds, so
  // its pending queue fills, while the other four ports look up pages of the
  // same set every few cycles, mostly pages whose walk should be ending:
  // walking, on offer, taken and in the queue.
  localparam int JOIN_PENDING_ROUNDS = 12;
  localparam int JOIN_PENDING_BOUND = 6000;

  task automatic test_join_pending();
    int helpers[4];
    bit ports[NUM_PORTS];
    helpers = '{1, 6, 11, 12};
    join_answer_bound = JOIN_PENDING_BOUND;
    no_answer_cycles = 2 * JOIN_PENDING_BOUND;
    enforce_walks();
    join_build();
    ports = '{default: 1};
    for (int round = 0; round < JOIN_PENDING_ROUNDS; round++) begin
      bit [63:0] pages[$];
      bit guest[$];
      int waited;
      axi.latency = 60 + 30 * (round % 4);
      axi.jitter = 20;
      axi.ar_ready_percent = round % 2 ? 50 : 100;
      axi.r_valid_percent = round % 3 == 0 ? 60 : 100;
      for (int i = 0; i < 48; i++) begin
        guest.push_back(round % 3 == 1 && i % 2 == 1);
        pages.push_back(join_new_page(guest[i], (i + round) % NUM_BANKS));
      end

      // Four distinct pages on each of twelve ports, with pages shared between ports
      begin
        int sender;
        sender = 0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          bit helper;
          helper = 0;
          foreach (helpers[h]) if (helpers[h] == p) helper = 1;
          if (helper) continue;
          for (int k = 0; k < 4; k++) begin
            int index;
            index = (sender * 4 + k + (k == 3 ? 8 * round : 0)) % pages.size();
            send(p, make_req(guest[index] ? join_guest_ctx : join_ctx, pages[index] + 64'($urandom_range(4095)),
                             p % 2 ? ACCESS_FETCH : ACCESS_LOAD));
          end
          sender++;
        end
      end

      // Helpers join pages of the set until the set is answered
      waited = 0;
      while (!join_ports_idle(ports) && waited < JOIN_PENDING_BOUND) begin
        if (waited < 2000 && waited % 3 == 0)
          foreach (helpers[h])
            if (agents[helpers[h]].items.num() == 0 && agents[helpers[h]].busy < 2 && $urandom_range(3) == 0) begin
              int index;
              int near[$];
              // Mostly pages whose walk should be ending, so that misses meet the take
              foreach (pages[i]) begin
                longint unsigned key;
                key = walk_key(ctx_normalize(guest[i] ? join_guest_ctx : join_ctx), pages[i][PAGE_OFFSET_W +: VPN_W]);
                if (join_pages[key].state == JOIN_WALK && cycle - join_pages[key].walk_cycle >= 2 * axi.latency)
                  near.push_back(i);
              end
              index = near.size() != 0 && $urandom_range(3) != 0 ? near[$urandom_range(near.size() - 1)]
                                                                : $urandom_range(pages.size() - 1);
              send(helpers[h], make_req(guest[index] ? join_guest_ctx : join_ctx,
                                        pages[index] + 64'($urandom_range(4095)),
                                        helpers[h] % 2 ? ACCESS_FETCH : ACCESS_STORE));
            end
        @(negedge clk);
        waited++;
      end
      if (!join_ports_idle(ports))
        sb.fail($sformatf("join_pending: round %0d not answered within %0d cycles", round, JOIN_PENDING_BOUND));
      wait_cycles(20);
    end
    join_finish("join_pending");
    join_close("join_pending", 1);
    join_require("join_pending", "cycles with a miss in the pending queue", join_pending_cycles, 500);
    join_require("join_pending", "misses decided while the walk runs", join_phase_count[PHASE_WALKING], 100);
    join_require("join_pending", "misses decided before their page's walk started", join_phase_count[PHASE_QUEUED], 600);
    join_require("join_pending", "misses decided after the take", join_phase_count[PHASE_TAKEN] +
                 join_phase_count[PHASE_TAKE], 10);
    sb.check(join_dropped == 0, $sformatf("join_pending: %0d fills dropped without a broadcast", join_dropped));
    check_walks("join_pending", 100);
  endtask

  // JOIN_RANDOM
  // Overlapping bursts of two to six ports on one to three cold pages of any
  // bank, 0 to 12 cycles apart, and late misses for recent pages whose walk
  // should be ending, with L2 hits on a busy bank, AXI back-pressure, and now
  // and then a fence or a remapped and fenced page.
  localparam int JOIN_RANDOM_LOOKUPS = 5000;
  localparam int JOIN_RANDOM_BOUND = 3000;

  task automatic test_join_random();
    bit [63:0] recent[$];
    bit recent_guest[$];
    bit loaders[NUM_PORTS];
    int sent;
    int fences;
    int remaps;
    int bursts;
    join_answer_bound = JOIN_RANDOM_BOUND;
    no_answer_cycles = 2 * JOIN_RANDOM_BOUND;
    axi.ar_ready_percent = 70;
    axi.r_valid_percent = 80;
    axi.jitter = 6;
    enforce_walks();
    join_build();
    sent = 0;
    fences = 0;
    remaps = 0;
    bursts = 0;
    while (sent < JOIN_RANDOM_LOOKUPS) begin
      int pages;
      int count;
      bit [63:0] chosen[$];
      bit chosen_guest[$];
      int plan_port[$];
      int plan_step[$];
      int plan_page[$];
      axi.latency = $urandom_range(2, 40);

      // A new load bank now and then, from the ports that no burst uses
      if (bursts % 8 == 0) begin
        loaders = '{default: 0};
        for (int p = 12; p < NUM_PORTS; p++) loaders[p] = $urandom_range(1);
        join_load($urandom_range(NUM_BANKS - 1), loaders);
      end

      pages = $urandom_range(1, 3);
      for (int i = 0; i < pages; i++) begin
        bit guest;
        if (recent.size() != 0 && $urandom_range(4) == 0) begin
          int index;
          index = $urandom_range(recent.size() - 1);
          chosen.push_back(recent[index]);
          chosen_guest.push_back(recent_guest[index]);
        end else begin
          guest = $urandom_range(3) == 0;
          chosen.push_back(join_new_page(guest, $urandom_range(NUM_BANKS - 1)));
          chosen_guest.push_back(guest);
          recent.push_back(chosen[$]);
          recent_guest.push_back(guest);
          if (recent.size() > 24) begin
            void'(recent.pop_front());
            void'(recent_guest.pop_front());
          end
        end
      end
      count = $urandom_range(2, 6);
      for (int i = 0; i < count; i++) begin
        plan_port.push_back($urandom_range(11));
        plan_step.push_back(i == 0 ? 0 : $urandom_range(12));
        plan_page.push_back($urandom_range(pages - 1));
      end
      // Late misses for recent pages whose walk should be ending
      foreach (recent[i]) begin
        longint unsigned key;
        key = walk_key(ctx_normalize(recent_guest[i] ? join_guest_ctx : join_ctx), recent[i][PAGE_OFFSET_W +: VPN_W]);
        if (join_pages[key].state == JOIN_WALK && cycle - join_pages[key].walk_cycle >= 2 * axi.latency &&
            $urandom_range(1) == 0) begin
          int port;
          port = $urandom_range(11);
          if (agents[port].busy + agents[port].items.num() < 6) begin
            send(port, make_req(recent_guest[i] ? join_guest_ctx : join_ctx, recent[i] + 64'($urandom_range(4095)),
                                port % 2 ? ACCESS_FETCH : ACCESS_LOAD));
            sent++;
          end
        end
      end

      for (int step = 0; step <= 12; step++) begin
        foreach (plan_port[i])
          if (plan_step[i] == step && agents[plan_port[i]].busy + agents[plan_port[i]].items.num() < 6) begin
            send(plan_port[i], make_req(chosen_guest[plan_page[i]] ? join_guest_ctx : join_ctx,
                                        chosen[plan_page[i]] + 64'($urandom_range(4095)),
                                        plan_port[i] % 2 ? ACCESS_FETCH : access_e'($urandom_range(2))));
            sent++;
          end
        @(negedge clk);
      end

      // Fences: a page of the recent set, its ASID, or a remap of one of its pages
      if ($urandom_range(19) == 0 && recent.size() != 0) begin
        int index;
        int core;
        fence_t item;
        index = $urandom_range(recent.size() - 1);
        core = $urandom_range(NUM_CORES - 1);
        case ($urandom_range(3))
          0: item = recent_guest[index] ? make_fence(FENCE_HFENCE_VVMA, 1, recent[index], 1, join_guest_ctx.asid, 1,
                                                     join_guest_ctx.vmid)
                                        : make_fence(FENCE_SFENCE_VMA, 1, recent[index], 1, join_ctx.asid, 0, 0);
          1: item = make_fence(FENCE_SFENCE_VMA, 0, 0, 1, join_ctx.asid, 0, 0);
          2: item = make_fence(FENCE_HFENCE_GVMA, 0, 0, 0, 0, 1, join_vm.vmid);
          default: begin
            leaf_rec_t leaf;
            bit found;
            found = 0;
            foreach (world.leaves[i])
              if (world.leaves[i].scope.base == recent[index] &&
                  world.leaves[i].ctx == (recent_guest[index] ? join_guest_ctx : join_ctx)) begin
                leaf = world.leaves[i];
                found = 1;
              end
            if (found) begin
              mem.write(leaf.addr, mem.read(leaf.addr) ^ (64'd1 << (10 + 20 + $urandom_range(3))), leaf.scope);
              remaps++;
              item = covering_fence(leaf, 1);
            end else begin
              item = make_fence(FENCE_SFENCE_VMA, 1, recent[index], 1, join_ctx.asid, 0, 0);
            end
          end
        endcase
        if (fencers[core].idle()) begin
          void'(fencers[core].items.try_put(item));
          fences++;
        end
      end
      bursts++;
      wait_cycles($urandom_range(0, 30));
    end
    join_finish("join_random");
    join_close("join_random", 1);
    $display("join_random: %0d bursts, %0d lookups sent, %0d fences, %0d remapped pages", bursts, sent, fences,
             remaps);
    join_require("join_random", "lookups sent", sent, JOIN_RANDOM_LOOKUPS);
    join_require("join_random", "broadcasts", join_broadcasts, 20);
    join_require("join_random", "misses decided while the walk runs", join_phase_count[PHASE_WALKING], 200);
    join_require("join_random", "misses decided after the take", join_phase_count[PHASE_TAKEN] +
                 join_phase_count[PHASE_TAKE], 10);
    check_walks("join_random", 200);
  endtask
