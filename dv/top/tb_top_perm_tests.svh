  // PERMISSION MIX
  // Cached pages of varied permissions in both stages, looked up back to back
  // on one port with access fields that change from one lookup to the next,
  // among misses that fill the MSHRs, pages filled while more lookups wait on
  // them, and fences.
  localparam int PERM_PORTS = 8;              // cores 0 to 3, both ports
  localparam int PERM_CONTEXTS = 6;
  localparam int PERM_WARM = 6;               // warm 4 KiB pages of each context
  localparam int PERM_WARM_FETCH = 4;         // of them, warmed on the instruction ports
  localparam int PERM_COLD = 192;             // cold 4 KiB pages of each context
  localparam int PERM_ROUNDS = 60;
  localparam int PERM_ITEMS = 10;             // lookups of a port in a round, besides a flood
  localparam int PERM_FLOOD = L1_MSHRS + 1;   // cold pages in a row, one more than the MSHRs
  localparam int PERM_CANDIDATES = 8;
  localparam int PERM_RARE = 12;              // planned lookups below which an outcome is sought
  localparam int PERM_HELD_OPEN = L1_MSHRS;   // lookups of the port unanswered when a held one is accepted

  typedef struct {
    int              port;
    lookup_req_t     request;
    longint unsigned accept;
    longint unsigned answer;      // zero until answered
    int              previous;    // record of the lookup accepted before it on the port, or -1
    int              stall;       // cycles it was offered and not accepted
    int              open;        // lookups of the port unanswered when it was accepted
    bit              counted;     // accepted after the warm-up
    bit              fence_open;  // a fence was in flight at acceptance
    bit              known_page;  // the port had an answer for the page before
  } perm_record_t;

  ctx_t            perm_ctx[PERM_CONTEXTS];
  tb_vm            perm_vm[PERM_CONTEXTS];
  target_t         perm_warm[$];
  target_t         perm_warm_fetch[$];
  int              perm_cold_next[PERM_CONTEXTS];
  bit              perm_watch;
  bit              perm_counting;
  perm_record_t    perm_records[$];
  int              perm_open[NUM_PORTS][TAGS];
  int              perm_last[NUM_PORTS];
  int              perm_waiting[NUM_PORTS];
  bit              perm_known[NUM_PORTS][longint unsigned];
  longint unsigned perm_cycle;
  int              perm_planned[string];
  int              perm_class[string];
  int              perm_fences;
  int              perm_refetches;
  lookup_req_t     perm_previous[NUM_PORTS];  // the last lookup sent to each port
  bit              perm_have_previous[NUM_PORTS];

  // LOOKUP MONITOR
  // Sampled at the clock edge like the scoreboard, answers before acceptances
  always @(posedge clk) begin
    perm_cycle++;
    if (perm_watch && rst_n) perm_sample();
  end

  // Misses that the test ports' L1s send again for a cached page
`ifndef GATE_NETLIST
  always @(posedge clk)
    if (perm_counting && rst_n)
      for (int p = 0; p < PERM_PORTS; p++)
        if (dut.u_sched.i_miss_valid[p] && dut.u_sched.i_miss[p].refetch) perm_refetches++;
`endif

  function automatic void perm_sample();
    bit fence_open;
    fence_open = 0;
    foreach (fencers[c]) if (fencers[c].active) fence_open = 1;
    for (int p = 0; p < PERM_PORTS; p++) begin
      if (answer_valid[p] && perm_open[p][answer[p].tag] >= 0) begin
        int index;
        index = perm_open[p][answer[p].tag];
        perm_records[index].answer = perm_cycle;
        perm_open[p][answer[p].tag] = -1;
        perm_known[p][page_key(perm_records[index].request.ctx, perm_records[index].request.vaddr)] = 1;
      end
      if (lookup_valid[p] && !lookup_ready[p]) perm_waiting[p]++;
      if (lookup_valid[p] && lookup_ready[p]) begin
        perm_record_t record;
        record.port = p;
        record.request = lookup[p];
        record.accept = perm_cycle;
        record.answer = 0;
        record.previous = perm_last[p];
        record.stall = perm_waiting[p];
        record.open = 0;
        for (int t = 0; t < TAGS; t++) if (perm_open[p][t] >= 0) record.open++;
        record.counted = perm_counting;
        record.fence_open = fence_open;
        record.known_page = perm_known[p].exists(page_key(lookup[p].ctx, lookup[p].vaddr));
        perm_records.push_back(record);
        perm_open[p][lookup[p].tag] = perm_records.size() - 1;
        perm_last[p] = perm_records.size() - 1;
        perm_waiting[p] = 0;
      end
    end
  endfunction

  // WORLD
  // Legal leaf encodings only: R, RW, X, RX or RWX, A set, and U set in the G stage
  function automatic bit [63:0] perm_flags(bit g_stage);
    bit [63:0] flags;
    case ($urandom_range(4))
      0: flags = PTE_R;
      1: flags = PTE_R | PTE_W;
      2: flags = PTE_X;
      3: flags = PTE_R | PTE_X;
      default: flags = PTE_R | PTE_W | PTE_X;
    endcase
    flags |= PTE_V | PTE_A;
    if (g_stage || $urandom_range(1) == 1) flags |= PTE_U;
    if ($urandom_range(99) < (g_stage ? 75 : 60)) flags |= PTE_D;
    return flags;
  endfunction

  // Warm pages take every kind of leaf, so that each outcome can come from an L1 hit
  function automatic bit [63:0] perm_warm_flags(int index, bit g_stage);
    bit [63:0] s1_flags[PERM_WARM];
    bit [63:0] g_flags[PERM_WARM];
    s1_flags = '{PTE_R | PTE_W | PTE_X | PTE_U | PTE_D, PTE_R | PTE_W | PTE_D, PTE_X | PTE_U,
                 PTE_R, PTE_R | PTE_X | PTE_U, PTE_R | PTE_W | PTE_U};
    g_flags = '{PTE_R | PTE_W | PTE_X | PTE_D, PTE_X, PTE_R | PTE_W | PTE_D, PTE_R | PTE_X,
                PTE_R | PTE_W, PTE_R | PTE_W | PTE_X | PTE_D};
    if (g_stage) return g_flags[index] | PTE_V | PTE_A | PTE_U;
    return s1_flags[index] | PTE_V | PTE_A;
  endfunction

  function automatic bit [63:0] perm_base(int k);
    case (k)
      0: return 64'h0000_0000_5000_0000;
      1: return 64'h0000_3000_0000_0000;
      2: return 64'h0000_0000_5000_0000;
      3: return 64'h0000_2000_0000_0000;
      4: return 64'h0000_0000_1020_0000;  // guest physical, Bare VS stage
      default: return 64'h0000_0000_5000_0000;
    endcase
  endfunction

  // Guest physical page of page index of context k, where a G stage maps it
  function automatic bit [55:0] perm_gpa(int k, int index, int level);
    if (level > 0) return 56'h0000_1080_0000 + 56'(k * 4 + index) * 56'h20_0000;
    if (k == 4) return 56'(perm_base(4)) + 56'(index) * 4096;
    return 56'h0000_1000_0000 + 56'(k) * 56'h8_0000 + 56'(index) * 4096;
  endfunction

  function automatic bit [43:0] perm_frame(int k, int index, int level);
    if (level > 0) return 44'h00_0B00_0000 + 44'(k * 4 + index) * 512;
    return 44'h00_0A00_0000 + 44'(k) * 44'h1_0000 + 44'(index);
  endfunction

  function automatic target_t perm_map(int k, int index, int level);
    target_t target;
    ctx_t ctx;
    bit [63:0] vaddr;
    bit [55:0] gpa;
    bit [55:0] placed;
    bit [63:0] s1_flags;
    bit [63:0] g_flags;
    ctx = perm_ctx[k];
    s1_flags = perm_flags(0);
    g_flags = perm_flags(1);
    if (level == 0 && index < PERM_WARM) begin
      s1_flags = perm_warm_flags(index, 0);
      g_flags = perm_warm_flags((index + 3 * (k % 2)) % PERM_WARM, 1);
    end
    vaddr = perm_base(k) + (level > 0 ? 64'h0000_0000_1000_0000 + 64'(index) * 64'h20_0000 : 64'(index) * 4096);
    gpa = perm_gpa(k, index, level);
    placed = 1;
    if (!ctx.v || ctx.g_mode == MODE_BARE) begin
      placed = world.map_leaf(ctx, perm_vm[k], vaddr, level, make_pte(perm_frame(k, index, level), s1_flags));
    end else begin
      if (ctx.s1_mode == MODE_BARE) vaddr = 64'(gpa);
      else placed = world.map_leaf(ctx, perm_vm[k], vaddr, level, make_pte(44'(gpa >> 12), s1_flags));
      if (placed != 0)
        placed = world.map_g(perm_vm[k], gpa, level, make_pte(perm_frame(k, index, level), g_flags));
    end
    if (placed == 0) $fatal(1, "perm_mix: page %0d of context %0d not mapped", index, k);
    target.ctx = ctx;
    target.vaddr = vaddr;
    target.level = level;
    return target;
  endfunction

  function automatic void perm_build();
    tb_vm sv39x4_vm;
    tb_vm sv48x4_vm;
    tb_vm bare_vm;
    sv39x4_vm = world.new_vm(MODE_SV39, 14'h1A1);
    sv48x4_vm = world.new_vm(MODE_SV48, 14'h1A2);
    bare_vm = world.new_vm(MODE_BARE, 14'h1A3);
    perm_vm = '{null, null, sv39x4_vm, sv48x4_vm, sv39x4_vm, bare_vm};
    perm_ctx[0] = world.new_ctx(0, MODE_SV39, 16'h01A1, null);
    perm_ctx[1] = world.new_ctx(0, MODE_SV48, 16'h01A2, null);
    perm_ctx[2] = world.new_ctx(1, MODE_SV39, 16'h01A3, sv39x4_vm);
    perm_ctx[3] = world.new_ctx(1, MODE_SV48, 16'h01A4, sv48x4_vm);
    perm_ctx[4] = world.new_ctx(1, MODE_BARE, 16'h0000, sv39x4_vm);
    perm_ctx[5] = world.new_ctx(1, MODE_SV39, 16'h01A5, bare_vm);
    for (int k = 0; k < PERM_CONTEXTS; k++) begin
      for (int i = 0; i < PERM_WARM; i++) begin
        target_t target;
        target = perm_map(k, i, 0);
        perm_warm.push_back(target);
        if (i < PERM_WARM_FETCH) perm_warm_fetch.push_back(target);
      end
      for (int i = PERM_WARM; i < PERM_WARM + PERM_COLD; i++) void'(perm_map(k, i, 0));
      perm_cold_next[k] = PERM_WARM;
    end

    // 2 MiB pages: V=0, VS over G stage, and G stage under a Bare VS stage
    foreach (perm_ctx[k])
      if (k == 0 || k == 3 || k == 4) begin
        target_t target;
        target = perm_map(k, 0, 1);
        perm_warm.push_back(target);
        perm_warm_fetch.push_back(target);
        if (k != 4) perm_warm.push_back(perm_map(k, 1, 1));
      end
  endfunction

  // LOOKUPS
  function automatic bit perm_same_fields(lookup_req_t a, lookup_req_t b);
    return a.access == b.access && a.priv_s == b.priv_s && a.sum == b.sum && a.mxr == b.mxr &&
           a.vs_mxr == b.vs_mxr && a.hlvx == b.hlvx;
  endfunction

  // A lookup with the access fields of another
  function automatic lookup_req_t perm_with_fields(lookup_req_t request, lookup_req_t source);
    request.access = source.access;
    request.priv_s = source.priv_s;
    request.sum = source.sum;
    request.mxr = source.mxr;
    request.vs_mxr = source.vs_mxr;
    request.hlvx = source.hlvx;
    return request;
  endfunction

  function automatic int perm_kind(lookup_req_t request);
    return request.hlvx ? 4 : int'(request.access);
  endfunction

  function automatic string perm_kind_name(int kind);
    case (kind)
      0: return "load";
      1: return "store";
      2: return "AMO";
      3: return "fetch";
      default: return "HLVX";
    endcase
  endfunction

  function automatic string perm_outcome(model_rsp_t result);
    if (result.rsp.fault == FAULT_NONE) return "granted";
    if (result.reason == REASON_PERMISSION && result.stage == STAGE_FIRST) return "page fault";
    if (result.reason == REASON_PERMISSION && result.stage == STAGE_G_FINAL) return "guest-page fault";
    return "other fault";
  endfunction

  function automatic string perm_plan_key(lookup_req_t request, model_rsp_t result);
    return $sformatf("V=%0d %s %s", request.ctx.v, perm_kind_name(perm_kind(request)), perm_outcome(result));
  endfunction

  function automatic lookup_rsp_t perm_expect(lookup_req_t request);
    model_rsp_t result;
    result = sb.model.translate(request);
    return result.rsp;
  endfunction

  // Fetches go to the instruction ports only, and HLVX only to guest loads
  function automatic lookup_req_t perm_draw_fields(int port, lookup_req_t request);
    int pick;
    request.hlvx = 1'b0;
    if (port % 2 == 1) begin
      request.access = ACCESS_FETCH;
    end else begin
      pick = $urandom_range(99);
      if (pick < 35) request.access = ACCESS_LOAD;
      else if (pick < 55) request.access = ACCESS_STORE;
      else if (pick < 72) request.access = ACCESS_AMO;
      else begin
        request.access = ACCESS_LOAD;
        request.hlvx = request.ctx.v;
      end
    end
    request.priv_s = 1'($urandom);
    request.sum = 1'($urandom);
    request.mxr = $urandom_range(99) < 40;
    request.vs_mxr = $urandom_range(99) < 40;
    request.prefetch = $urandom_range(99) < 5;
    return request;
  endfunction

  function automatic bit [63:0] perm_address(target_t target);
    bit [63:0] offset;
    offset = 64'($urandom_range(511)) * 8;
    if (target.level > 0) offset += 64'($urandom_range(511)) << 12;
    return target.vaddr + offset;
  endfunction

  // Fields unlike the previous lookup's, preferring ones under which either
  // lookup would be answered otherwise, outcomes planned least so far, and
  // loads that SUM, MXR or the VS stage's MXR decide. With want_guest set, a
  // G-stage denial is preferred.
  function automatic lookup_req_t perm_choose(int port, target_t target, lookup_req_t previous,
                                               bit have_previous, bit want_guest);
    lookup_req_t base;
    lookup_req_t best;
    int best_score;
    base = '0;
    base.ctx = target.ctx;
    base.vaddr = perm_address(target);
    best = base;
    best_score = -1;
    for (int i = 0; i < PERM_CANDIDATES; i++) begin
      lookup_req_t candidate;
      model_rsp_t result;
      string key;
      int score;
      candidate = perm_draw_fields(port, base);
      if (have_previous && perm_same_fields(candidate, previous)) continue;
      result = sb.model.translate(candidate);
      key = perm_plan_key(candidate, result);
      score = $urandom_range(1);
      if (!perm_planned.exists(key) || perm_planned[key] < PERM_RARE) score += 3;
      if (want_guest && perm_outcome(result) == "guest-page fault") score += 8;
      if (candidate.access == ACCESS_LOAD) begin
        lookup_req_t other;
        other = candidate;
        other.sum = !other.sum;
        if (perm_expect(other) != result.rsp) score += 3;
        other = candidate;
        other.mxr = !other.mxr;
        if (perm_expect(other) != result.rsp) score += 3;
        other = candidate;
        other.vs_mxr = !other.vs_mxr;
        if (perm_expect(other) != result.rsp) score += 3;
      end
      if (have_previous) begin
        if (perm_expect(perm_with_fields(candidate, previous)) != result.rsp) score += 2;
        if (perm_expect(perm_with_fields(previous, candidate)) != perm_expect(previous)) score += 2;
      end
      if (score > best_score) begin
        best = candidate;
        best_score = score;
      end
    end
    if (best_score < 0) begin
      best = perm_with_fields(base, previous);
      best.priv_s = !previous.priv_s;
    end
    begin
      string key;
      key = perm_plan_key(best, sb.model.translate(best));
      perm_planned[key] = perm_planned.exists(key) ? perm_planned[key] + 1 : 1;
    end
    return best;
  endfunction

  function automatic void perm_send(int port, target_t target, bit want_guest);
    lookup_req_t request;
    request = perm_choose(port, target, perm_previous[port], perm_have_previous[port], want_guest);
    send(port, request);
    perm_previous[port] = request;
    perm_have_previous[port] = 1;
  endfunction

  // A page no port has looked up, or a warm one when a context runs out
  function automatic target_t perm_cold(int port);
    int k;
    k = $urandom_range(PERM_CONTEXTS - 1);
    if (perm_cold_next[k] >= PERM_WARM + PERM_COLD) return perm_warm_target(port);
    perm_cold_next[k]++;
    return perm_target(k, perm_cold_next[k] - 1);
  endfunction

  function automatic target_t perm_target(int k, int index);
    target_t target;
    target.ctx = perm_ctx[k];
    target.level = 0;
    target.vaddr = perm_ctx[k].v && perm_ctx[k].s1_mode == MODE_BARE ? 64'(perm_gpa(k, index, 0))
                                                                     : perm_base(k) + 64'(index) * 4096;
    return target;
  endfunction

  function automatic target_t perm_warm_target(int port);
    if (port % 2 == 1) return perm_warm_fetch[$urandom_range(perm_warm_fetch.size() - 1)];
    return perm_warm[$urandom_range(perm_warm.size() - 1)];
  endfunction

  // One round of a port: sometimes a flood of cold pages that leaves a lookup
  // held, then warm pages among cold pages looked up several times in a row
  function automatic void perm_round(int port, int round);
    int sent;
    if ((round + port) % 4 == 0) begin
      for (int i = 0; i < PERM_FLOOD; i++) perm_send(port, perm_cold(port), 0);
      perm_send(port, perm_warm_target(port), 1);
    end
    sent = 0;
    while (sent < PERM_ITEMS) begin
      if ($urandom_range(99) < 18) begin
        target_t target;
        int repeats;
        target = perm_cold(port);
        repeats = $urandom_range(3);
        for (int i = 0; i <= repeats; i++) perm_send(port, target, 0);
        sent += repeats + 1;
      end else begin
        perm_send(port, perm_warm_target(port), 0);
        sent++;
      end
    end
  endfunction

  // FENCES
  // Fences of cached pages, their address spaces and their VMIDs. Memory
  // does not change, so every fence only removes translations.
  function automatic fence_t perm_fence();
    int pick;
    target_t target;
    pick = $urandom_range(99);
    target = perm_warm[$urandom_range(perm_warm.size() - 1)];
    if (pick < 10)
      return make_fence(FENCE_SFENCE_VMA, 0, 0, 1, perm_ctx[$urandom_range(1)].asid, 0, 0);
    if (pick < 20)
      return make_fence(FENCE_HFENCE_VVMA, 0, 0, 0, 0, 1, perm_vm[2 + $urandom_range(3)].vmid);
    if (!target.ctx.v)
      return make_fence(FENCE_SFENCE_VMA, 1, target.vaddr, 1, target.ctx.asid, 0, 0);
    if (pick < 70 && target.ctx.s1_mode != MODE_BARE)
      return make_fence(FENCE_HFENCE_VVMA, 1, target.vaddr, 1, target.ctx.asid, 1, target.ctx.vmid);
    return make_fence(FENCE_HFENCE_GVMA, 1, target.ctx.s1_mode == MODE_BARE ? target.vaddr : 64'h1000_0000,
                      0, 0, 1, target.ctx.vmid);
  endfunction

  // REPORT
  function automatic void perm_count(string name);
    perm_class[name] = perm_class.exists(name) ? perm_class[name] + 1 : 1;
  endfunction

  function automatic int perm_classed(string name);
    return perm_class.exists(name) ? perm_class[name] : 0;
  endfunction

  // Each answer after the warm-up, by what the model gives for it, for it
  // with one field changed, and for it with the fields of its neighbours
  function automatic void perm_tally();
    lookup_rsp_t expected[$];
    foreach (perm_records[i]) expected.push_back(perm_expect(perm_records[i].request));
    foreach (perm_records[i]) begin
      perm_record_t record;
      model_rsp_t result;
      bit fast;
      bit v;
      string kind;
      record = perm_records[i];
      if (!record.counted || record.answer == 0) continue;
      result = sb.model.translate(record.request);
      fast = record.answer - record.accept == longint'(L1_HIT_CYCLES);
      v = record.request.ctx.v;
      kind = perm_kind_name(perm_kind(record.request));
      perm_count($sformatf("V=%0d %s %s, %s", v, kind, perm_outcome(result), fast ? "L1 hit" : "slower"));
      if (record.known_page && perm_outcome(result) == "guest-page fault")
        perm_count($sformatf("V=1 %s guest-page fault, page cached", kind));
      if (fast && record.fence_open) perm_count("L1 hit with a fence in flight");

      // Fields that decide an L1 hit
      if (fast) begin
        lookup_req_t other;
        other = record.request;
        other.priv_s = !other.priv_s;
        if (perm_expect(other) != expected[i]) perm_count($sformatf("V=%0d L1 hit decided by priv_s", v));
        other = record.request;
        other.sum = !other.sum;
        if (perm_expect(other) != expected[i]) perm_count($sformatf("V=%0d L1 hit decided by sum", v));
        other = record.request;
        other.mxr = !other.mxr;
        if (perm_expect(other) != expected[i]) perm_count($sformatf("V=%0d L1 hit decided by mxr", v));
        other = record.request;
        other.vs_mxr = !other.vs_mxr;
        if (perm_expect(other) != expected[i]) perm_count($sformatf("V=%0d L1 hit decided by vs_mxr", v));
        if (record.request.access == ACCESS_LOAD && v) begin
          other = record.request;
          other.hlvx = !other.hlvx;
          if (perm_expect(other) != expected[i]) perm_count("V=1 L1 hit decided by hlvx");
        end
        if (record.request.access != ACCESS_FETCH) begin
          other = record.request;
          other.hlvx = 1'b0;
          other.access = record.request.access == ACCESS_LOAD ? ACCESS_STORE : ACCESS_LOAD;
          if (perm_expect(other) != expected[i]) perm_count($sformatf("V=%0d L1 hit decided by access", v));
        end
        if (!v && record.request.vs_mxr && !record.request.mxr && record.request.access == ACCESS_LOAD) begin
          other = record.request;
          other.mxr = 1'b1;
          if (perm_expect(other) != expected[i]) perm_count("V=0 L1 hit load that vs_mxr does not grant");
        end
      end
      if (v && !record.request.mxr && record.request.vs_mxr && record.request.access == ACCESS_LOAD &&
          !record.request.hlvx && record.known_page && perm_outcome(result) == "guest-page fault")
        perm_count("V=1 G-stage load denial with vs_mxr set");

      // Neighbours on the port
      if (record.previous >= 0 && perm_records[record.previous].counted &&
          perm_records[record.previous].answer != 0) begin
        perm_record_t earlier;
        bit this_fast;
        bit earlier_fast;
        bit this_differs;
        bit earlier_differs;
        bit same_page;
        earlier = perm_records[record.previous];
        this_fast = fast;
        earlier_fast = earlier.answer - earlier.accept == longint'(L1_HIT_CYCLES);
        this_differs = perm_expect(perm_with_fields(record.request, earlier.request)) != expected[i];
        earlier_differs = perm_expect(perm_with_fields(earlier.request, record.request)) != expected[record.previous];
        same_page = page_key(record.request.ctx, record.request.vaddr) ==
                    page_key(earlier.request.ctx, earlier.request.vaddr);
        if (this_fast && this_differs) perm_count("L1 hit that the previous lookup's fields would change");
        if (earlier_fast && earlier_differs) perm_count("L1 hit that the next lookup's fields would change");
        if (record.accept == earlier.accept + 1 && ((this_fast && this_differs) || (earlier_fast && earlier_differs)))
          perm_count("L1 hit accepted next to a lookup whose fields would change it");
        if (record.stall > 0 && earlier.answer > record.accept && (this_differs || earlier_differs))
          perm_count("pair across a stall, the first still unanswered, either changed by the other's fields");
        if (record.stall > 0 && earlier.answer > record.accept && this_fast && this_differs)
          perm_count("L1 hit accepted after a stall that the held lookup's fields would change");
        if (same_page && !this_fast && !earlier_fast && expected[i] != expected[record.previous])
          perm_count("two lookups of a page being filled, answered differently");
        if (same_page && earlier.previous >= 0 && page_key(perm_records[earlier.previous].request.ctx,
                                                          perm_records[earlier.previous].request.vaddr) ==
                                                 page_key(record.request.ctx, record.request.vaddr) && this_differs)
          perm_count("third or later lookup of a page in a row, changed by the previous fields");
        if (earlier.open >= PERM_HELD_OPEN && earlier.known_page && earlier_differs &&
            perm_outcome(sb.model.translate(earlier.request)) == "guest-page fault")
          perm_count("G-stage denial of a cached page accepted behind four unanswered lookups, changed by the next lookup's fields");
      end
    end
  endfunction

  // Classes the test is meant to reach, with the least count of each
  function automatic void perm_require(string name, int least, ref int missed);
    int count;
    count = perm_classed(name);
    $display("perm_mix: %s: %0d (at least %0d)%s", name, count, least, count < least ? ", NOT REACHED" : "");
    if (count < least) missed++;
    sb.check(count >= least, $sformatf("perm_mix: %s reached %0d times, at least %0d needed", name, count, least));
  endfunction

  function automatic void perm_report();
    int missed;
    missed = 0;
    $display("perm_mix: answers after the warm-up by class");
    foreach (perm_class[name]) $display("perm_mix: %s: %0d", name, perm_class[name]);
    $display("perm_mix: classes the test must reach");
    for (int v = 0; v < 2; v++)
      for (int kind = 0; kind < (v == 1 ? 5 : 4); kind++) begin
        perm_require($sformatf("V=%0d %s granted, L1 hit", v, perm_kind_name(kind)), 3, missed);
        perm_require($sformatf("V=%0d %s page fault, L1 hit", v, perm_kind_name(kind)), 3, missed);
        if (v == 1) perm_require($sformatf("V=1 %s guest-page fault, page cached", perm_kind_name(kind)), 3, missed);
      end
    for (int v = 0; v < 2; v++) begin
      perm_require($sformatf("V=%0d L1 hit decided by priv_s", v), 10, missed);
      perm_require($sformatf("V=%0d L1 hit decided by sum", v), 10, missed);
      perm_require($sformatf("V=%0d L1 hit decided by mxr", v), 10, missed);
      perm_require($sformatf("V=%0d L1 hit decided by access", v), 10, missed);
    end
    perm_require("V=1 L1 hit decided by vs_mxr", 10, missed);
    perm_require("V=1 L1 hit decided by hlvx", 10, missed);
    perm_require("V=0 L1 hit load that vs_mxr does not grant", 3, missed);
    perm_require("V=1 G-stage load denial with vs_mxr set", 3, missed);
    perm_require("L1 hit that the previous lookup's fields would change", 100, missed);
    perm_require("L1 hit that the next lookup's fields would change", 100, missed);
    perm_require("L1 hit accepted next to a lookup whose fields would change it", 20, missed);
    perm_require("pair across a stall, the first still unanswered, either changed by the other's fields", 10, missed);
    perm_require("L1 hit accepted after a stall that the held lookup's fields would change", 3, missed);
    perm_require("two lookups of a page being filled, answered differently", 10, missed);
    perm_require("third or later lookup of a page in a row, changed by the previous fields", 5, missed);
    perm_require("G-stage denial of a cached page accepted behind four unanswered lookups, changed by the next lookup's fields", 1, missed);
    perm_require("L1 hit with a fence in flight", 10, missed);
    perm_class["refetch misses from the test ports"] = perm_refetches;
    perm_require("refetch misses from the test ports", 10, missed);
    $display("perm_mix: %0d classes not reached", missed);
  endfunction

  task automatic test_perm_mix();
    int stalls;
    int stalled;
    int counted;
    int answered;
    perm_build();
    axi.latency = 50;
    axi.jitter = 20;
    foreach (perm_open[p, t]) perm_open[p][t] = -1;
    foreach (perm_last[p]) perm_last[p] = -1;
    perm_watch = 1;
    reset_block(5);

    // Warm-up: every warm page once on each port
    for (int p = 0; p < PERM_PORTS; p++) begin
      target_t pages[$];
      pages = p % 2 == 1 ? perm_warm_fetch : perm_warm;
      foreach (pages[i]) perm_send(p, pages[i], 0);
    end
    drain(20000);
    perm_planned.delete();

    // Mixed rounds, each given once the ports have nearly run out of lookups
    perm_counting = 1;
    for (int round = 0; round < PERM_ROUNDS; round++) begin
      int waited;
      for (int p = 0; p < PERM_PORTS; p++) perm_round(p, round);

      // One fence a round, from cores 4 to 7 in turn
      begin
        int core;
        core = NUM_CORES / 2 + round % (NUM_CORES / 2);
        if (fencers[core].idle()) begin
          void'(fencers[core].items.try_put(perm_fence()));
          perm_fences++;
        end
      end

      waited = 0;
      while (waited < 20000) begin
        bit low;
        low = 1;
        for (int p = 0; p < PERM_PORTS; p++) if (agents[p].items.num() > 2) low = 0;
        if (low) break;
        @(negedge clk);
        waited++;
      end
      if (waited >= 20000) sb.fail($sformatf("perm_mix round %0d: the ports did not take their lookups", round));
    end
    wait_fences(4000);
    drain(40000);
    perm_counting = 0;
    perm_watch = 0;

    stalls = 0;
    stalled = 0;
    counted = 0;
    answered = 0;
    foreach (perm_records[i])
      if (perm_records[i].counted) begin
        counted++;
        stalls += perm_records[i].stall;
        if (perm_records[i].stall > 0) stalled++;
        if (perm_records[i].answer != 0) answered++;
      end
    $display("perm_mix: %0d lookups after the warm-up, %0d answered, %0d accepted after a stall, %0d stall cycles, %0d fences",
             counted, answered, stalled, stalls, perm_fences);
    perm_tally();
    perm_report();
  endtask
