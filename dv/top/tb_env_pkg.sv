// Agents, memory slave, far end, scoreboard and coverage of the top-level testbench.
package tb_env_pkg;
  import hs_pkg::*;
  import tb_mem_pkg::*;
  import tb_model_pkg::*;

  localparam int unsigned TAGS = 1 << TAG_W;
  localparam int L1_HIT_CYCLES = 2;
  localparam int L2_HIT_CYCLES = 10;

  // TARGETS
  localparam int L2_MISS_TO_FILL_CYCLES = 8;
  localparam int GRANT_BOUND = PORT_QUEUE_DEPTH * NUM_PORTS;
  localparam real L2_HIT_RATE = 3.4;
  localparam int L2_HIT_ANSWER_BOUND = GRANT_BOUND + L2_HIT_CYCLES - 1;
  localparam real READS_PER_WALK = 2.5;
  localparam real CYCLES_PER_WALK = 20.0;
  localparam int SYNC_ADDRESS_CYCLES = 40;
  localparam int SYNC_WIDE_CYCLES = 400;

  typedef enum int {
    PATH_NO_WALK,
    PATH_L1_HIT,
    PATH_L2_HIT,
    PATH_WALK,
    PATH_REFETCH
  } path_e;

  typedef struct {
    ctx_t      ctx;
    bit [63:0] vaddr;  // base of the leaf
    int        level;  // pages below it that traffic may touch
  } target_t;

  function automatic longint unsigned page_key(ctx_t ctx, bit [63:0] vaddr);
    ctx_t normal;
    bit [63:0] key;
    normal = ctx_normalize(ctx);
    key = vaddr >> 12;
    key ^= {normal.asid, normal.vmid, normal.v, normal.s1_mode, normal.g_mode, 29'd0};
    key ^= 64'(normal.s1_root) * 64'h9E37_79B9_7F4A_7C15;
    key ^= 64'(normal.g_root) * 64'hC2B2_AE3D_27D4_EB4F;
    return key;
  endfunction

  // COVERAGE
  class tb_coverage;
    int mode_mix;
    int s1_level;
    int g_level;
    int fault_stage;
    int reason;
    int access;
    int path;
    int pair_access;
    int fence_kind;
    int fence_operands;  // address, then ASID or VMID
    bit fence_from_far_end;
    int misaligned_stage;
    int misaligned_level;
    int split_levels;  // 4 * guest level + host level
    int race_delay;
    bit race_last_read;
    int race_outcome;  // answered before the write, with the new mapping after it, or the old
    int global_kind;
    int burst_together;
    bit burst_two_cores;

    covergroup cg_answer;
      cp_mode_mix: coverpoint mode_mix {
        bins v0[] = {[0:2]};
        bins v1[] = {[4:12]};
      }
      cp_s1_level: coverpoint s1_level {
        bins bare = {-1};
        bins size[] = {[0:3]};
      }
      cp_g_level: coverpoint g_level {
        bins bare = {-1};
        bins size[] = {[0:3]};
      }
      cp_levels: cross cp_s1_level, cp_g_level;
      cp_fault_stage: coverpoint fault_stage {
        bins none = {0};
        bins page_first = {5};
        bins guest_implicit = {10};
        bins guest_final = {11};
        bins access_first = {13};
        bins access_implicit = {14};
        bins access_final = {15};
      }
      cp_reason: coverpoint reason {
        bins reason[] = {[0:12]};
      }
      cp_access: coverpoint access {
        bins kind[] = {[0:4]};
      }
      cp_path: coverpoint path {
        bins path[] = {[0:4]};
      }
      cp_access_fault: cross cp_access, cp_fault_stage;
    endgroup

    covergroup cg_fence;
      cp_kind: coverpoint fence_kind {
        bins kind[] = {[0:2]};
      }
      cp_operands: coverpoint fence_operands {
        bins operands[] = {[0:3]};
      }
      cp_kind_operands: cross cp_kind, cp_operands;
      cp_from_far_end: coverpoint fence_from_far_end;
    endgroup

    covergroup cg_coalesce;
      cp_pair: coverpoint pair_access {
        bins pair[] = {[0:15]};
      }
    endgroup

    // CORNER CASES
    // Superpage faults by stage: V=0, VS stage, implicit and final G stage
    covergroup cg_misaligned;
      cp_stage: coverpoint misaligned_stage {
        bins first_v0 = {0};
        bins first_vs = {1};
        bins guest_implicit = {2};
        bins guest_final = {3};
      }
      cp_level: coverpoint misaligned_level {
        bins mega = {1};
        bins giga = {2};
      }
      cp_stage_level: cross cp_stage, cp_level;
    endgroup

    // Translations of a guest superpage past its first host page
    covergroup cg_split;
      cp_levels: coverpoint split_levels {
        bins guest_2m_host_4k = {4};
        bins guest_1g_host_4k = {8};
        bins guest_1g_host_2m = {9};
      }
    endgroup

    // A leaf changed and fenced after the walk read it
    covergroup cg_race;
      cp_delay: coverpoint race_delay {
        bins same = {0};
        bins near = {[1:4]};
        bins far = {[5:16]};
      }
      cp_last_read: coverpoint race_last_read;
      cp_outcome: coverpoint race_outcome {
        bins before_write = {0};
        bins new_after_write = {1};
      }
      cp_delay_last: cross cp_delay, cp_last_read;
    endgroup

    // A global page kept in the L1 across a fence of its ASID
    covergroup cg_global;
      cp_kind: coverpoint global_kind {
        bins sfence_vma = {0};
        bins hfence_vvma = {1};
      }
    endgroup

    // Lookups of one cold page accepted in one cycle
    covergroup cg_burst;
      cp_together: coverpoint burst_together {
        bins two = {2};
        bins three = {3};
        bins more = {[4:6]};
      }
      cp_two_cores: coverpoint burst_two_cores {
        bins cores = {1};
      }
    endgroup

    function new();
      cg_answer = new();
      cg_coalesce = new();
      cg_fence = new();
      cg_misaligned = new();
      cg_split = new();
      cg_race = new();
      cg_global = new();
      cg_burst = new();
    endfunction

    function void sample_fence(fence_t fence, bit from_far_end);
      fence_kind = int'(fence.kind);
      fence_operands = 2 * int'(fence.has_addr) +
                       int'(fence.kind == FENCE_HFENCE_GVMA ? fence.has_vmid : fence.has_asid);
      fence_from_far_end = from_far_end;
      cg_fence.sample();
    endfunction

    function void sample_answer(lookup_req_t request, model_rsp_t model, path_e kind);
      mode_mix = request.ctx.v ? 4 + 3 * int'(request.ctx.s1_mode) + int'(request.ctx.g_mode)
                               : int'(request.ctx.s1_mode);
      s1_level = model.s1_level;
      g_level = model.g_level;
      fault_stage = 4 * int'(model.rsp.fault) + int'(model.stage);
      reason = int'(model.reason);
      access = request.hlvx ? 4 : int'(request.access);
      path = int'(kind);
      cg_answer.sample();
      if (model.reason == REASON_MISALIGNED) begin
        misaligned_stage = model.stage == STAGE_FIRST ? int'(request.ctx.v) :
                           model.stage == STAGE_G_IMPLICIT ? 2 : 3;
        misaligned_level = model.stage == STAGE_FIRST ? model.s1_level :
                           model.stage == STAGE_G_IMPLICIT ? model.implicit_level : model.g_level;
        cg_misaligned.sample();
      end
      if (request.ctx.v && model.rsp.fault == FAULT_NONE && model.g_level >= 0 &&
          model.s1_level > model.g_level &&
          ((request.vaddr >> (PAGE_OFFSET_W + LEVEL_VPN_W * model.g_level)) &
           ((64'd1 << (LEVEL_VPN_W * (model.s1_level - model.g_level))) - 1)) != 0) begin
        split_levels = 4 * model.s1_level + model.g_level;
        cg_split.sample();
      end
    endfunction

    function void sample_race(int delay, bit last_read, int outcome);
      race_delay = delay;
      race_last_read = last_read;
      race_outcome = outcome;
      cg_race.sample();
    endfunction

    function void sample_global(bit guest);
      global_kind = int'(guest);
      cg_global.sample();
    endfunction

    function void sample_burst(int together, bit two_cores);
      burst_together = together;
      burst_two_cores = two_cores;
      cg_burst.sample();
    endfunction

    function void sample_pair(access_e first, access_e second);
      pair_access = 4 * int'(first) + int'(second);
      cg_coalesce.sample();
    endfunction
  endclass

  // SCOREBOARD
  typedef struct {
    bit              valid;
    lookup_req_t     request;
    longint unsigned accept_cycle;
    bit              paired;
    access_e         pair_access;
    bit              seen_before;
  } pending_t;

  class tb_scoreboard;
    tb_ref_model     model;
    tb_memory        mem;
    tb_coverage      coverage;
    pending_t        pending[NUM_PORTS][TAGS];
    int              outstanding;
    int              passed;
    int              failed;
    int              printed;
    bit              translated[longint unsigned];
    bit              traced[bit [63:0]];

    // Statistics
    int              answers;
    int              path_count[5];
    int              reason_count[13];
    int              stage_count[4];
    int              window_answers;
    int              window_slow_answers;
    int              window_max_slow;
    longint unsigned window_latency_sum;

    // Answers past the L1 of lookups accepted from accept_from until before accept_until
    longint unsigned accept_from = '1;
    longint unsigned accept_until = '1;
    int              accepted_slow_answers;
    int              accepted_max_slow;
    int              max_no_walk_latency;
    int              port_max_slow[NUM_PORTS];
    int              port_slow_answers[NUM_PORTS];

    // Answers for watched pages accepted from watch_since on
    bit              watched[longint unsigned];
    longint unsigned watch_since;
    longint unsigned watch_write_cycle;
    int              watch_fast;
    int              watch_slow;
    int              watch_old;
    int              watch_new;

    function new(tb_memory mem);
      this.mem = mem;
      model = new(mem);
      coverage = new();
    endfunction

    function void pass();
      passed++;
    endfunction

    function void fail(string message);
      failed++;
      if (printed < 40) begin
        printed++;
        $error("%s", message);
      end
    endfunction

    function void check(bit condition, string message);
      if (condition) pass();
      else fail(message);
    endfunction

    function string describe(lookup_req_t request);
      return $sformatf({"va=%h acc=%0d s=%0d sum=%0d mxr=%0d vsmxr=%0d hlvx=%0d v=%0d ",
                        "s1=%0d asid=%h root=%h g=%0d vmid=%h groot=%h"},
                       request.vaddr, int'(request.access), request.priv_s, request.sum,
                       request.mxr, request.vs_mxr, request.hlvx, request.ctx.v,
                       int'(request.ctx.s1_mode), request.ctx.asid, request.ctx.s1_root,
                       int'(request.ctx.g_mode), request.ctx.vmid, request.ctx.g_root);
    endfunction

    static function string describe_rsp(lookup_rsp_t rsp);
      return $sformatf("fault=%0d ppn=%h gpa=%h implicit=%0d", int'(rsp.fault), rsp.ppn, rsp.gpa,
                       rsp.implicit);
    endfunction

    function void accept(int port, lookup_req_t request, longint unsigned cycle);
      pending_t entry;
      if (pending[port][request.tag].valid)
        fail($sformatf("port %0d tag %0d accepted twice", port, request.tag));
      entry.valid = 1;
      entry.request = request;
      entry.accept_cycle = cycle;
      entry.paired = 0;
      entry.pair_access = ACCESS_LOAD;
      entry.seen_before = translated.exists(page_key(request.ctx, request.vaddr));
      pending[port][request.tag] = entry;
      outstanding++;
    endfunction

    function void mark_pair(int port, int tag, access_e other);
      pending[port][tag].paired = 1;
      pending[port][tag].pair_access = other;
    endfunction

    function int answer(int port, lookup_rsp_t rsp, longint unsigned cycle, bit in_window);
      pending_t entry;
      model_rsp_t legal[$];
      bit matched;
      int latency;
      path_e kind;
      lookup_rsp_t seen;
      if (!pending[port][rsp.tag].valid) begin
        fail($sformatf("port %0d answer with tag %0d and no lookup outstanding (%s)", port,
                       rsp.tag, describe_rsp(rsp)));
        return -1;
      end
      entry = pending[port][rsp.tag];
      pending[port][rsp.tag].valid = 0;
      outstanding--;
      answers++;
      latency = int'(cycle - entry.accept_cycle);
      model.legal_answers(entry.request, entry.accept_cycle, cycle, legal);
      seen = rsp;
      seen.tag = '0;
      matched = 0;
      foreach (legal[i]) if (legal[i].rsp == seen) matched = 1;
      if (matched) begin
        pass();
      end else begin
        string expected;
        expected = "";
        foreach (legal[i]) expected = {expected, " {", describe_rsp(legal[i].rsp), "}"};
        fail($sformatf("port %0d tag %0d %s: expected%s, seen {%s}, accepted in cycle %0d, latency %0d",
                       port, rsp.tag, describe(entry.request), expected, describe_rsp(rsp),
                       entry.accept_cycle, latency));
        if (traced.size() < 8 && !traced.exists(entry.request.vaddr >> 12)) begin
          traced[entry.request.vaddr >> 12] = 1;
          model.trace = 1;
          void'(model.translate(entry.request));
          model.trace = 0;
        end
      end

      // Answers the L1 gives alone come exactly two cycles after acceptance
      if (legal[0].no_walk) begin
        check(latency == L1_HIT_CYCLES,
              $sformatf("port %0d tag %0d %s: walk-free answer after %0d cycles, expected %0d",
                        port, rsp.tag, describe(entry.request), latency, L1_HIT_CYCLES));
        if (latency > max_no_walk_latency) max_no_walk_latency = latency;
      end

      if (legal[0].no_walk) kind = PATH_NO_WALK;
      else if (latency <= L1_HIT_CYCLES) kind = PATH_L1_HIT;
      else if (entry.seen_before && legal[0].stage == STAGE_G_FINAL &&
               legal[0].reason == REASON_PERMISSION) kind = PATH_REFETCH;
      else if (entry.seen_before && latency <= L2_HIT_CYCLES + 2) kind = PATH_L2_HIT;
      else kind = PATH_WALK;
      path_count[kind]++;
      reason_count[int'(legal[0].reason)]++;
      stage_count[int'(legal[0].stage)]++;
      coverage.sample_answer(entry.request, legal[0], kind);
      if (entry.paired && kind == PATH_WALK)
        coverage.sample_pair(entry.request.access, entry.pair_access);
      if (legal[0].rsp.fault == FAULT_NONE)
        translated[page_key(entry.request.ctx, entry.request.vaddr)] = 1;
      if (watched.exists(page_key(entry.request.ctx, entry.request.vaddr)) &&
          entry.accept_cycle >= watch_since) begin
        if (latency <= L1_HIT_CYCLES) watch_fast++;
        else watch_slow++;
        // Memory holds the new mapping once it has been written
        if (cycle > watch_write_cycle) begin
          model_rsp_t now;
          now = model.translate(entry.request);
          if (now.rsp == seen) watch_new++;
          else watch_old++;
        end
      end

      if (latency > L1_HIT_CYCLES) begin
        port_slow_answers[port]++;
        if (latency > port_max_slow[port]) port_max_slow[port] = latency;
      end
      if (in_window) begin
        window_answers++;
        if (latency > L1_HIT_CYCLES) begin
          window_slow_answers++;
          window_latency_sum += longint'(latency);
          if (latency > window_max_slow) window_max_slow = latency;
        end
      end
      if (entry.accept_cycle >= accept_from && entry.accept_cycle < accept_until && latency > L1_HIT_CYCLES) begin
        accepted_slow_answers++;
        if (latency > accepted_max_slow) accepted_max_slow = latency;
      end
      return latency;
    endfunction

    function void watch(longint unsigned since);
      watched.delete();
      watch_since = since;
      watch_write_cycle = NEVER;
      watch_fast = 0;
      watch_slow = 0;
      watch_old = 0;
      watch_new = 0;
    endfunction

    function int watched_outstanding();
      int count;
      count = 0;
      foreach (pending[port, tag])
        if (pending[port][tag].valid && pending[port][tag].accept_cycle >= watch_since &&
            watched.exists(page_key(pending[port][tag].request.ctx, pending[port][tag].request.vaddr)))
          count++;
      return count;
    endfunction

    function void open_window();
      window_answers = 0;
      window_slow_answers = 0;
      window_max_slow = 0;
      window_latency_sum = 0;
      accepted_slow_answers = 0;
      accepted_max_slow = 0;
    endfunction

    // Reset abandons every lookup in flight
    function void abandon();
      foreach (pending[port, tag]) pending[port][tag].valid = 0;
      outstanding = 0;
    endfunction

    function void report_missing(longint unsigned cycle);
      foreach (pending[port, tag]) begin
        if (pending[port][tag].valid)
          fail($sformatf("port %0d tag %0d %s accepted in cycle %0d: no answer by cycle %0d",
                         port, tag, describe(pending[port][tag].request),
                         pending[port][tag].accept_cycle, cycle));
      end
    endfunction

    function longint unsigned oldest(longint unsigned cycle);
      longint unsigned age;
      age = 0;
      foreach (pending[port, tag])
        if (pending[port][tag].valid && cycle - pending[port][tag].accept_cycle > age)
          age = cycle - pending[port][tag].accept_cycle;
      return age;
    endfunction
  endclass

  // MISS PATH MONITOR
  // Follows each L1 miss from the scheduler's miss port to its bank lookup and
  // to the fill back at the L1, matched by port and MSHR. Each MSHR keeps its
  // misses in order, in case it sends again before an earlier one is granted.
  class tb_miss_monitor;
    longint unsigned queued[NUM_PORTS][L1_MSHRS][$];  // cycles the misses entered the queue
    longint unsigned sent[NUM_PORTS][L1_MSHRS][$];    // same, kept until the fill
    bit              window;
    int              misses;
    int              grants;
    int              fills;
    int              unmatched;
    int              max_wait;
    longint unsigned wait_sum;
    int              over_bound;
    int              max_fill;
    int              wait_histogram[8];  // by eight-cycle steps, the last one open

    function void open_window();
      window = 1;
      misses = 0;
      grants = 0;
      fills = 0;
      unmatched = 0;
      max_wait = 0;
      wait_sum = 0;
      over_bound = 0;
      max_fill = 0;
      foreach (wait_histogram[i]) wait_histogram[i] = 0;
    endfunction

    // Misses still queued at the end of the window count with their wait so far
    function void close_window(longint unsigned cycle, int bound);
      for (int p = 0; p < NUM_PORTS; p++)
        for (int m = 0; m < L1_MSHRS; m++)
          for (int i = 0; i < queued[p][m].size(); i++) begin
            int wait_cycles;
            wait_cycles = int'(cycle - queued[p][m][i]);
            if (wait_cycles > max_wait) max_wait = wait_cycles;
            if (wait_cycles > bound) over_bound++;
          end
      window = 0;
    endfunction

    function void abandon();
      for (int p = 0; p < NUM_PORTS; p++)
        for (int m = 0; m < L1_MSHRS; m++) begin
          queued[p][m].delete();
          sent[p][m].delete();
        end
    endfunction

    function void enter(int port, int mshr, longint unsigned cycle);
      queued[port][mshr].push_back(cycle);
      sent[port][mshr].push_back(cycle);
      if (window) misses++;
    endfunction

    function void grant(int port, int mshr, longint unsigned cycle, int bound);
      int wait_cycles;
      if (queued[port][mshr].size() == 0) begin
        if (window) unmatched++;
        return;
      end
      wait_cycles = int'(cycle - queued[port][mshr].pop_front());
      if (!window) return;
      grants++;
      wait_sum += longint'(wait_cycles);
      if (wait_cycles > max_wait) max_wait = wait_cycles;
      if (wait_cycles > bound) over_bound++;
      wait_histogram[wait_cycles / 8 > 7 ? 7 : wait_cycles / 8]++;
    endfunction

    function void fill(int port, int mshr, longint unsigned cycle);
      int latency;
      if (sent[port][mshr].size() == 0) return;
      latency = int'(cycle - sent[port][mshr].pop_front());
      if (!window) return;
      fills++;
      if (latency > max_fill) max_fill = latency;
    endfunction

    function real mean_wait();
      return grants ? real'(wait_sum) / real'(grants) : 0.0;
    endfunction
  endclass

  // TRAFFIC
  class tb_traffic;
    target_t targets[$];
    int      store_percent;
    int      amo_percent;
    int      user_percent;
    int      attribute_percent;  // chance of random SUM, MXR, HLVX
    int      prefetch_percent;
    int      spread_pages;       // 4 KiB pages touched inside a larger leaf

    // Distinct pages of one context in a scrambled order
    bit          sweep_enable;
    ctx_t        sweep_ctx;
    bit [63:0]   sweep_base;
    int unsigned sweep_pages;
    int unsigned sweep_next;

    function new();
      store_percent = 25;
      amo_percent = 5;
      user_percent = 50;
      attribute_percent = 30;
      prefetch_percent = 5;
      spread_pages = 4;
    endfunction

    function void add(ctx_t ctx, bit [63:0] vaddr, int level);
      target_t target;
      target.ctx = ctx;
      target.vaddr = vaddr;
      target.level = level;
      targets.push_back(target);
    endfunction

    function lookup_req_t make(int port, target_t target);
      lookup_req_t request;
      int pick;
      bit [63:0] offset;
      request = '0;
      request.ctx = target.ctx;
      offset = 64'($urandom_range(4095));
      if (target.level > 0 && spread_pages > 1) begin
        bit [63:0] pages;
        pages = 64'd1 << (LEVEL_VPN_W * target.level);
        if (pages > 64'(spread_pages)) pages = 64'(spread_pages);
        offset += 64'($urandom_range(32'(pages) - 1)) << 12;
      end
      request.vaddr = target.vaddr + offset;
      pick = $urandom_range(99);
      if (port % 2 == 1) request.access = ACCESS_FETCH;
      else if (pick < amo_percent) request.access = ACCESS_AMO;
      else if (pick < amo_percent + store_percent) request.access = ACCESS_STORE;
      else request.access = ACCESS_LOAD;
      request.priv_s = $urandom_range(99) >= user_percent;
      if ($urandom_range(99) < attribute_percent) begin
        request.sum = 1'($urandom);
        request.mxr = 1'($urandom);
        request.vs_mxr = 1'($urandom);
        request.hlvx = request.ctx.v && request.access == ACCESS_LOAD && $urandom_range(3) == 0;
      end
      request.prefetch = $urandom_range(99) < prefetch_percent;

      // Fields the modes leave unused carry noise
      if (request.ctx.s1_mode == MODE_BARE && $urandom_range(1)) begin
        request.ctx.asid = ASID_W'($urandom);
        request.ctx.s1_root = {$urandom, $urandom};
      end
      if (!request.ctx.v && $urandom_range(1)) begin
        request.ctx.g_mode = mode_e'($urandom_range(2));
        request.ctx.vmid = VMID_W'($urandom);
        request.ctx.g_root = {$urandom, $urandom};
      end
      return request;
    endfunction

    function lookup_req_t next(int port);
      if (sweep_enable) begin
        target_t target;
        longint unsigned page;
        page = (longint'(sweep_next) * 64'd40503) % longint'(sweep_pages);
        sweep_next++;
        target.ctx = sweep_ctx;
        target.vaddr = sweep_base + (64'(page) << 12);
        target.level = 0;
        return make(port, target);
      end
      return make(port, targets[$urandom_range(targets.size() - 1)]);
    endfunction
  endclass

  // LOOKUP AGENT
  class tb_lookup_agent;
    int                        port;
    std::mailbox #(lookup_req_t) items;
    tb_traffic                 traffic;
    int                        budget;
    int                        idle_percent;
    int                        max_outstanding;
    bit                        presenting;
    lookup_req_t               current;
    bit                        tag_busy[TAGS];
    int                        busy;
    bit                        hold;           // no new lookup but a burst one
    lookup_req_t               burst_items[$];
    bit                        current_burst;
    longint unsigned           burst_accept_cycle;

    function new(int port);
      this.port = port;
      items = new();
      idle_percent = 0;
      max_outstanding = TAGS;
    endfunction

    function void accepted(longint unsigned cycle);
      if (current_burst) burst_accept_cycle = cycle;
      current_burst = 0;
      presenting = 0;
      tag_busy[current.tag] = 1;
      busy++;
    endfunction

    function void answered(int tag);
      if (tag_busy[tag]) begin
        tag_busy[tag] = 0;
        busy--;
      end
    endfunction

    function void abandon();
      foreach (tag_busy[i]) tag_busy[i] = 0;
      busy = 0;
    endfunction

    function void drop_pending();
      lookup_req_t item;
      presenting = 0;
      current_burst = 0;
      burst_items.delete();
      budget = 0;
      while (items.try_get(item) > 0) begin
      end
    endfunction

    function bit idle();
      return !presenting && items.num() == 0 && budget == 0 && burst_items.size() == 0;
    endfunction

    // Valid for the next cycle
    // A burst lookup skips the idle draw, so that every port of a burst
    // presents in the same cycle.
    function bit drive();
      bit burst;
      burst = !presenting && burst_items.size() != 0 && busy < max_outstanding;
      if (burst || (!presenting && !hold && busy < max_outstanding && $urandom_range(99) >= idle_percent)) begin
        lookup_req_t item;
        bit have;
        have = 0;
        if (burst) begin
          item = burst_items.pop_front();
          current_burst = 1;
          have = 1;
        end else if (items.try_get(item) > 0) have = 1;
        else if (traffic != null && budget > 0) begin
          item = traffic.next(port);
          budget--;
          have = 1;
        end
        if (have) begin
          int start;
          start = $urandom_range(TAGS - 1);
          for (int i = 0; i < TAGS; i++) begin
            int tag;
            tag = (start + i) % TAGS;
            if (!tag_busy[tag]) begin
              item.tag = TAG_W'(tag);
              current = item;
              presenting = 1;
              break;
            end
          end
          if (!presenting) $fatal(1, "port %0d has no free tag", port);
        end
      end
      return presenting;
    endfunction
  endclass

  // FENCE AGENT
  class tb_fence_agent;
    int                   core;
    std::mailbox #(fence_t) items;
    bit                   active;
    bit                   cooldown;
    fence_t               current;
    longint unsigned      issue_cycle;
    int                   completed;
    longint unsigned      latencies[$];
    longint unsigned      done_cycles[$];

    function new(int core);
      this.core = core;
      items = new();
    endfunction

    function bit drive();
      if (!active && !cooldown && items.try_get(current) > 0) active = 1;
      cooldown = 0;
      return active;
    endfunction

    function bit idle();
      return !active && items.num() == 0;
    endfunction
  endclass

  // CROSS-CLUSTER FAR END
  // Takes each outgoing request when its valid rises and acknowledges it
  // ack_delay cycles later, in order. Acknowledges reach the block through a
  // link of link_delay cycles. The far end has its own reset, which forgets
  // the requests it holds but not the acknowledges already in the link, and
  // it takes a request again when valid is high after its reset.
  typedef struct {
    xc_req_t         request;
    longint unsigned due_cycle;
    longint unsigned take_cycle;
    int              generation;  // block resets before the request was taken
  } xc_taken_t;

  typedef struct {
    xc_taken_t       source;
    longint unsigned arrive_cycle;
  } xc_link_t;

  typedef struct {
    fence_t          fence;
    longint unsigned take_cycle;
  } xc_acked_t;

  class tb_xc_far_end;
    int                   ack_delay;
    int                   link_delay;
    bit                   hold;        // no acknowledge leaves while set
    xc_taken_t            taken[$];
    xc_link_t             link[$];
    bit                   last_valid;
    bit                   ack_valid;
    xc_ack_t              ack;
    xc_taken_t            ack_source;  // the request of the acknowledge driven
    int                   requests_seen;
    int                   resyncs_seen;
    int                   fences_seen;
    bit                   last_toggle;
    longint unsigned      resync_cycle;  // when the last resync was taken
    int                   acks_launched;
    int                   acks_in_reset;  // acknowledges that reached the block in its reset
    int                   acks_in_run;
    xc_acked_t            acked[$];

    // Incoming requests toward the block
    std::mailbox #(fence_t) to_send;
    bit                   req_valid;
    bit                   req_rest;  // the low cycle after an acknowledge
    xc_req_t              req;
    bit                   next_toggle;
    int                   incoming_done;

    function new();
      to_send = new();
      ack_delay = 16;
      link_delay = 0;
    endfunction

    function void abandon_acked();
      acked.delete();
    endfunction

    // Own reset: requests taken are forgotten, the link keeps its contents
    function void reset();
      taken.delete();
      last_valid = 1'b0;
      hold = 1'b0;
    endfunction
  endclass

  // AXI4 SLAVE MEMORY
  typedef struct {
    bit [AXI_ID_W-1:0] id;
    bit [55:0]         addr;
    int                beats;
    int                sent;
    longint unsigned   ready_cycle;
    longint unsigned   issue_cycle;
  } axi_read_t;

  typedef struct {
    bit [55:0]         addr;
    longint unsigned   issue_cycle;
    longint unsigned   done_cycle;  // cycle of the last beat
  } axi_done_t;

  class tb_axi_slave;
    tb_memory          mem;
    int                latency;
    int                jitter;
    int                ar_ready_percent;
    int                r_valid_percent;
    bit                out_of_order;
    axi_read_t         reads[$];
    bit                id_busy[1 << AXI_ID_W];
    bit                ar_ready;
    bit                r_valid;
    int                r_index;
    bit [AXI_ID_W-1:0] r_id;
    bit [63:0]         r_data;
    bit [1:0]          r_resp;
    bit                r_last;
    int                ar_count;
    int                beat_count;
    longint unsigned   delivered[bit [52:0]];  // cycle of the last beat of each word
    longint unsigned   issued[bit [52:0]];     // cycle of the last AR at each start word
    axi_done_t         finished[$];
    int                error_beats;
    int                line_reads;

    function new(tb_memory mem);
      this.mem = mem;
      latency = 10;
      jitter = 4;
      ar_ready_percent = 100;
      r_valid_percent = 100;
      out_of_order = 1;
    endfunction

    function void abandon();
      reads.delete();
      foreach (id_busy[i]) id_busy[i] = 0;
      r_valid = 0;
      ar_ready = 0;
    endfunction
  endclass

  // PAGE-TABLE WORLD
  localparam bit [55:0] HOST_S1_TABLES = 56'h0001_0000_0000;
  localparam bit [55:0] HOST_G_TABLES = 56'h0001_1000_0000;
  localparam bit [55:0] HOST_BARE_GUEST_TABLES = 56'h0001_2000_0000;
  localparam bit [55:0] TABLE_POOL_BYTES = 56'h0000_0100_0000;
  localparam bit [55:0] GUEST_POOL_GPA = 56'h0000_8000_0000;
  localparam bit [55:0] GUEST_POOL_OFFSET = 56'h0004_0000_0000;
  localparam bit [55:0] GUEST_DATA_GPA = 56'h0000_1000_0000;
  localparam bit [55:0] GUEST_DATA_BYTES = 56'h0000_3000_0000;

  class tb_vm;
    bit [VMID_W-1:0] vmid;
    mode_e           g_mode;
    bit [55:0]       g_root;
    tb_pt_builder    guest_tables;
  endclass

  typedef struct {
    bit [55:0] addr;
    scope_t    scope;
    ctx_t      ctx;
    bit [63:0] pte;
  } leaf_rec_t;

  class tb_world;
    tb_memory     mem;
    tb_traffic    traffic;
    tb_pt_builder s1_tables;
    tb_pt_builder g_tables;
    leaf_rec_t    leaves[$];
    int           vm_count;
    bit           address_spaces[bit [63:0]];
    bit [55:0]    data_gpa = GUEST_DATA_GPA;  // where populate places guest frames

    static function bit [VMID_W-1:0] vmid_of(tb_vm vm);
      return vm.vmid;
    endfunction

    function new(tb_memory mem, tb_traffic traffic);
      this.mem = mem;
      this.traffic = traffic;
      s1_tables = new(mem, SPACE_S1, HOST_S1_TABLES, HOST_S1_TABLES + 2 * TABLE_POOL_BYTES, 0);
      g_tables = new(mem, SPACE_G, HOST_G_TABLES, HOST_G_TABLES + 2 * TABLE_POOL_BYTES, 0);
    endfunction

    static function bit [63:0] level_size(int level);
      return level_bytes(level);
    endfunction

    function tb_vm new_vm(mode_e g_mode, bit [VMID_W-1:0] vmid);
      tb_vm vm;
      vm = new();
      vm.vmid = vmid;
      vm.g_mode = g_mode;
      if (g_mode == MODE_BARE) begin
        bit [55:0] base;
        base = HOST_BARE_GUEST_TABLES + 56'(vm_count) * TABLE_POOL_BYTES;
        vm.guest_tables = new(mem, SPACE_VS, base, base + TABLE_POOL_BYTES, 0);
      end else begin
        bit [55:0] base;
        base = GUEST_POOL_GPA + 56'(vm_count) * TABLE_POOL_BYTES;
        vm.g_root = g_tables.new_root(g_mode);
        g_tables.own_root(vm.g_root, g_mode, 0, vmid);
        vm.guest_tables = new(mem, SPACE_VS, base, base + TABLE_POOL_BYTES, GUEST_POOL_OFFSET);
        for (bit [55:0] gpa = base; gpa < base + TABLE_POOL_BYTES; gpa += 56'h20_0000)
          void'(g_tables.map(vm.g_root, g_mode, 64'(gpa), 1,
                             make_pte(44'((gpa + GUEST_POOL_OFFSET) >> 12),
                                      PTE_V | PTE_R | PTE_W | PTE_U | PTE_A | PTE_D)));
      end
      vm_count++;
      return vm;
    endfunction

    function ctx_t new_ctx(bit v, mode_e s1_mode, bit [ASID_W-1:0] asid, tb_vm vm);
      ctx_t ctx;
      ctx = '0;
      ctx.v = v;
      ctx.s1_mode = s1_mode;
      ctx.asid = asid;
      if (v) begin
        ctx.g_mode = vm.g_mode;
        ctx.vmid = vm.vmid;
        ctx.g_root = vm.g_root[55:12];
        if (s1_mode != MODE_BARE) begin
          ctx.s1_root = vm.guest_tables.new_root(s1_mode)[55:12];
          vm.guest_tables.own_root(56'(ctx.s1_root) << 12, s1_mode, asid, vm.vmid);
        end
      end else if (s1_mode != MODE_BARE) begin
        ctx.s1_root = s1_tables.new_root(s1_mode)[55:12];
        s1_tables.own_root(56'(ctx.s1_root) << 12, s1_mode, asid, 0);
      end

      // An ASID names one address space in its VMID, so a reuse with other
      // tables would be a stimulus error rather than a design fault
      if (s1_mode != MODE_BARE) begin
        bit [63:0] key;
        key = {33'd0, v, (v ? vmid_of(vm) : 14'd0), asid};
        if (address_spaces.exists(key)) $fatal(1, "ASID %h reused in VMID %h", asid, key[29:16]);
        address_spaces[key] = 1;
      end
      return ctx;
    endfunction

    function tb_pt_builder tables_of(ctx_t ctx, tb_vm vm);
      return ctx.v ? vm.guest_tables : s1_tables;
    endfunction

    // First-stage PTE at any level; returns its host address, 0 on a clash
    function bit [55:0] map_leaf(ctx_t ctx, tb_vm vm, bit [63:0] vaddr, int level,
                                 bit [63:0] pte);
      bit [55:0] addr;
      leaf_rec_t record;
      addr = tables_of(ctx, vm).map(56'(ctx.s1_root) << 12, ctx.s1_mode, vaddr, level, pte);
      if (addr == 0) return 0;
      record.addr = addr;
      record.ctx = ctx;
      record.pte = pte;
      record.scope.space = ctx.v ? SPACE_VS : SPACE_S1;
      record.scope.leaf = 1;
      record.scope.base = vaddr & ~(level_size(level) - 1);
      record.scope.level = level;
      record.scope.asid = ctx.asid;
      record.scope.global_page = pte[5];
      record.scope.vmid = ctx.vmid;
      leaves.push_back(record);
      if (pte[5]) begin
        global_rec_t global_page;
        global_page.ctx = ctx;
        global_page.base = record.scope.base;
        global_page.level = level;
        mem.globals.push_back(global_page);
      end
      return addr;
    endfunction

    function bit [55:0] map_g(tb_vm vm, bit [55:0] gpa, int level, bit [63:0] pte);
      bit [55:0] addr;
      leaf_rec_t record;
      addr = g_tables.map(vm.g_root, vm.g_mode, 64'(gpa), level, pte);
      if (addr == 0) return 0;
      record.addr = addr;
      record.ctx = '0;
      record.ctx.v = 1;
      record.ctx.vmid = vm.vmid;
      record.pte = pte;
      record.scope.space = SPACE_G;
      record.scope.leaf = 1;
      record.scope.base = 64'(gpa) & ~(level_size(level) - 1);
      record.scope.level = level;
      record.scope.asid = 0;
      record.scope.global_page = 0;
      record.scope.vmid = vm.vmid;
      leaves.push_back(record);
      return addr;
    endfunction

    static function bit [63:0] canonical(mode_e mode, bit [63:0] vaddr);
      int msb;
      msb = (mode == MODE_SV48) ? 47 : 38;
      return $signed(vaddr << (63 - msb)) >>> (63 - msb);
    endfunction

    // Chance of each leaf size in percent, 4 KiB first; a scenario may change them
    static int level_percent[4] = '{60, 25, 10, 5};

    static function int random_level(mode_e mode);
      int pick;
      pick = $urandom_range(99);
      if (pick < level_percent[0]) return 0;
      if (pick < level_percent[0] + level_percent[1]) return 1;
      if (pick < level_percent[0] + level_percent[1] + level_percent[2] || mode != MODE_SV48) return 2;
      return 3;
    endfunction

    // Mostly usable leaves, with every permission and encoding mix now and then
    static function bit [63:0] random_flags(bit g_stage);
      bit [63:0] flags;
      int pick;
      pick = $urandom_range(99);
      flags = PTE_V | PTE_A | PTE_D | PTE_U;
      if (pick < 40) flags |= PTE_R | PTE_W | PTE_X;
      else if (pick < 55) flags |= PTE_R | PTE_W;
      else if (pick < 65) flags |= PTE_R;
      else if (pick < 75) flags |= PTE_X;
      else if (pick < 85) flags |= PTE_R | PTE_X;
      else if (pick < 88) flags |= PTE_W;
      else flags |= PTE_R | PTE_W | PTE_X;
      if (g_stage) begin
        if ($urandom_range(99) < 5) flags &= ~PTE_U;
      end else begin
        if ($urandom_range(99) < 50) flags &= ~PTE_U;
        if ($urandom_range(99) < 15) flags |= PTE_G;
      end
      if ($urandom_range(99) < 5) flags &= ~PTE_A;
      if ($urandom_range(99) < 15) flags &= ~PTE_D;
      if ($urandom_range(99) < 3) flags |= 64'd1 << (54 + $urandom_range(9));
      return flags;
    endfunction

    // Host frames span bits 31:0 and 36, or all 44 bits with wide_frames set.
    // The upper bits are drawn by a call of their own so that the other tests
    // keep their draws.
    static bit wide_frames;

    static function bit [43:0] random_frame(int level, bit misaligned);
      bit [43:0] ppn;
      ppn = {12'd0, $urandom} & ~((44'd1 << (LEVEL_VPN_W * level)) - 1);
      if (wide_frames) ppn[43:32] = 12'($urandom);
      ppn[36] = 1'b1;
      if (misaligned && level > 0) ppn |= 44'd1 << $urandom_range(LEVEL_VPN_W * level - 1);
      return ppn;
    endfunction

    // Random leaves of one context, with their G-stage mappings
    function void populate(ctx_t ctx, tb_vm vm, int count);
      bit g_paged;
      g_paged = ctx.v && ctx.g_mode != MODE_BARE;
      if (ctx.s1_mode == MODE_BARE) begin
        for (int i = 0; i < count; i++) begin
          bit [63:0] vaddr;
          vaddr = {$urandom, $urandom} & 64'h00FF_FFFF_FFFF_F000;
          if (g_paged) begin
            int level;
            bit [55:0] gpa;
            level = random_level(vm.g_mode == MODE_SV48 ? MODE_SV48 : MODE_SV39);
            if (level > 2) level = 2;
            gpa = (data_gpa + (56'({$urandom, $urandom}) % GUEST_DATA_BYTES)) &
                  ~56'(level_size(level) - 1);
            void'(map_g(vm, gpa, level, make_pte(random_frame(level, $urandom_range(19) == 0),
                                                 random_flags(1))));
            vaddr = 64'(gpa);
            if ($urandom_range(19) == 0) vaddr[50 + $urandom_range(5)] = 1'b1;
            traffic.add(ctx, vaddr, level);
          end else begin
            if ($urandom_range(19) == 0) vaddr[56 + $urandom_range(7)] = 1'b1;
            traffic.add(ctx, vaddr, 0);
          end
        end
        return;
      end
      for (int i = 0; i < count; i++) begin
        int level;
        bit [63:0] vaddr;
        bit [63:0] flags;
        bit [43:0] ppn;
        level = random_level(ctx.s1_mode);
        vaddr = canonical(ctx.s1_mode, {$urandom, $urandom}) & ~(level_size(level) - 1);
        flags = random_flags(0);
        if (!ctx.v || !g_paged) begin
          ppn = random_frame(level, $urandom_range(19) == 0);
        end else begin
          bit [55:0] gpa;
          int g_level;
          gpa = (data_gpa + (56'({$urandom, $urandom}) % GUEST_DATA_BYTES)) &
                ~56'(level_size(level) - 1);
          if ($urandom_range(29) == 0) gpa[41 + $urandom_range(12)] = 1'b1;
          ppn = gpa[55:12];
          if ($urandom_range(19) == 0 && level > 0) ppn[0] = 1'b1;
          g_level = random_level(vm.g_mode);
          if (g_level > 2) g_level = 2;
          if ($urandom_range(9) != 0)
            void'(map_g(vm, gpa & ~56'(level_size(g_level) - 1), g_level,
                        make_pte(random_frame(g_level, $urandom_range(29) == 0),
                                 random_flags(1))));
        end
        if (map_leaf(ctx, vm, vaddr, level, make_pte(ppn, flags)) != 0)
          traffic.add(ctx, vaddr, level);
      end

      // Broken table entries, added last so that no later mapping walks through them
      for (int i = 0; i < count / 10 + 1; i++) begin
        bit [63:0] vaddr;
        bit [63:0] pte;
        int level;
        int kind;
        vaddr = canonical(ctx.s1_mode, {$urandom, $urandom}) & ~64'hFFF;
        kind = $urandom_range(g_paged ? 3 : 1);
        case (kind)
          0: begin  // pointer at the last level
            level = 0;
            pte = make_pte(44'h00_0100_0000 + 44'($urandom_range(4095)), PTE_V);
          end
          1: begin  // pointer with A, D or U set
            level = 1;
            pte = make_pte(44'h00_0100_0000 + 44'($urandom_range(4095)),
                           PTE_V | (64'd1 << (4 + 2 * $urandom_range(1) + $urandom_range(1))));
          end
          2: begin  // pointer to a guest physical page the G stage does not map
            level = 1;
            pte = make_pte(44'h00_0006_0000 + 44'($urandom_range(65535)), PTE_V);
          end
          default: begin  // pointer above the guest physical range
            level = 1;
            pte = make_pte(44'h00_0006_0000 | (44'd1 << (38 + $urandom_range(5))), PTE_V);
          end
        endcase
        if (map_leaf(ctx, vm, vaddr & ~(level_size(level) - 1), level, pte) != 0)
          traffic.add(ctx, vaddr, 0);
      end

      // Unmapped and non-canonical addresses
      for (int i = 0; i < count / 8 + 1; i++) begin
        bit [63:0] vaddr;
        vaddr = canonical(ctx.s1_mode, {$urandom, $urandom}) & ~64'hFFF;
        if ($urandom_range(1) == 0) vaddr[63 - $urandom_range(10)] ^= 1'b1;
        traffic.add(ctx, vaddr, 0);
      end
    endfunction
  endclass

  // CONSTRAINED-RANDOM STIMULUS
  // Scenarios, phases, contexts, mutations and fences are drawn with
  // randomize(). Lookups are drawn procedurally by tb_traffic inside the ranges
  // of a tb_lookup_mix, because randomize() per lookup would slow the coverage
  // run in Verilator by orders of magnitude.
  class tb_lookup_mix;
    rand int unsigned store_percent;
    rand int unsigned amo_percent;
    rand int unsigned user_percent;
    rand int unsigned attribute_percent;
    rand int unsigned prefetch_percent;
    rand int unsigned spread_pages;
    rand int unsigned idle_percent;
    rand int unsigned lookups_per_port;

    constraint c_class_mix {
      store_percent inside {[0:50]};
      amo_percent inside {[0:15]};
      prefetch_percent inside {[0:20]};
    }
    constraint c_access_types {
      user_percent inside {[0:100]};
      attribute_percent inside {[0:60]};
    }
    constraint c_spread {
      spread_pages inside {1, 4, 16, 512};
    }
    constraint c_load {
      idle_percent inside {[0:60]};
      lookups_per_port inside {[40:160]};
    }

    function void apply(tb_traffic traffic);
      traffic.store_percent = int'(store_percent);
      traffic.amo_percent = int'(amo_percent);
      traffic.user_percent = int'(user_percent);
      traffic.attribute_percent = int'(attribute_percent);
      traffic.prefetch_percent = int'(prefetch_percent);
      traffic.spread_pages = int'(spread_pages);
    endfunction
  endclass

  // One lookup of a burst on one page from several ports
  class tb_lookup_item;
    rand access_e     access;
    rand bit          priv_s;
    rand bit          sum;
    rand bit          mxr;
    rand bit          vs_mxr;
    rand bit          hlvx;
    rand bit          prefetch;
    rand bit [11:0]   offset;
    bit               instruction_port;
    bit               guest;

    constraint c_access_types {
      instruction_port -> access == ACCESS_FETCH;
      !instruction_port -> access != ACCESS_FETCH;
    }
    constraint c_hlvx {
      hlvx -> (guest && access == ACCESS_LOAD);
    }
    constraint c_hints {
      prefetch dist {0 := 9, 1 := 1};
    }

    function lookup_req_t request(ctx_t ctx, bit [63:0] page);
      lookup_req_t item;
      item = '0;
      item.ctx = ctx;
      item.vaddr = page + 64'(offset);
      item.access = access;
      item.priv_s = priv_s;
      item.sum = sum;
      item.mxr = mxr;
      item.vs_mxr = vs_mxr;
      item.hlvx = hlvx;
      item.prefetch = prefetch;
      return item;
    endfunction
  endclass

  typedef enum int {
    MUTATE_FRAME,
    MUTATE_PERMISSION,
    MUTATE_INVALID,
    MUTATE_DIRTY,
    MUTATE_ACCESSED
  } mutation_e;

  // A write to one recorded leaf, and the fence that covers it
  class tb_pte_mutation;
    rand mutation_e   kind;
    rand int unsigned frame_bit;
    rand int unsigned permission_bit;
    rand int unsigned leaf_pick;
    rand bit          warm;        // cache the old translation on every port first
    rand bit          fenced;
    rand bit          by_address;
    rand int unsigned core;
    rand int unsigned settle;      // cycles from the write to the fence
    int unsigned      leaf_count;

    constraint c_kind {
      kind dist {MUTATE_FRAME := 3, MUTATE_PERMISSION := 3, MUTATE_INVALID := 2, MUTATE_DIRTY := 1,
                 MUTATE_ACCESSED := 1};
    }
    constraint c_bits {
      frame_bit < 6;
      permission_bit inside {[1:3]};
    }
    constraint c_leaf {
      leaf_pick < leaf_count;
    }
    constraint c_fence {
      fenced dist {1 := 4, 0 := 1};
      by_address dist {1 := 1, 0 := 1};
      !fenced -> !warm;
      core < NUM_CORES;
      settle inside {[0:30]};
    }

    function bit [63:0] apply(bit [63:0] pte);
      case (kind)
        MUTATE_FRAME: return pte ^ (64'd1 << (10 + 9 * 3 + frame_bit));
        MUTATE_PERMISSION: return pte ^ (64'd1 << permission_bit);
        MUTATE_INVALID: return pte & ~PTE_V;
        MUTATE_DIRTY: return pte ^ PTE_D;
        default: return pte ^ PTE_A;
      endcase
    endfunction
  endclass

  // One translation context of a scenario
  class tb_context_item;
    rand bit          v;
    rand mode_e       s1_mode;
    rand mode_e       g_mode;
    rand int unsigned mode_weight;
    rand int unsigned leaves;
    int unsigned      max_leaves;

    // Weights are drawn through mode_weight, because a dist that the other
    // constraints contradict makes randomize() fail in Verilator
    constraint c_modes {
      s1_mode inside {MODE_BARE, MODE_SV39, MODE_SV48};
      g_mode inside {MODE_BARE, MODE_SV39, MODE_SV48};
      mode_weight < 7;
      (mode_weight == 0) -> s1_mode == MODE_BARE;
      (mode_weight inside {[1:3]}) -> s1_mode == MODE_SV39;
      (mode_weight inside {[4:6]}) -> s1_mode == MODE_SV48;
      !v -> g_mode == MODE_BARE;
    }
    constraint c_leaves {
      leaves inside {[4:max_leaves]};
      (s1_mode == MODE_BARE) -> leaves <= max_leaves / 2;
    }

    function new();
      max_leaves = 40;
    endfunction
  endclass

  class tb_scenario;
    rand int unsigned contexts;
    rand int unsigned percent_4k;
    rand int unsigned percent_2m;
    rand int unsigned percent_1g;
    rand int unsigned percent_512g;
    rand int unsigned memory_latency;
    rand int unsigned memory_jitter;
    rand int unsigned ar_ready_percent;
    rand int unsigned r_valid_percent;
    rand bit          out_of_order;
    rand bit          xc_enable;
    rand int unsigned phases;

    constraint c_contexts {
      contexts inside {[2:6]};
    }
    constraint c_page_sizes {
      percent_4k inside {[30:80]};
      percent_2m inside {[10:40]};
      percent_1g inside {[5:20]};
      percent_512g inside {[0:10]};
      percent_4k + percent_2m + percent_1g + percent_512g == 100;
    }
    constraint c_memory {
      memory_latency inside {[4:120]};
      memory_jitter <= memory_latency;
      ar_ready_percent inside {[30:100]};
      r_valid_percent inside {[40:100]};
    }
    constraint c_phases {
      phases inside {[3:6]};
      xc_enable dist {0 := 1, 1 := 2};
    }

    function void apply(tb_axi_slave axi);
      tb_world::level_percent = '{int'(percent_4k), int'(percent_2m), int'(percent_1g), int'(percent_512g)};
      axi.latency = int'(memory_latency);
      axi.jitter = int'(memory_jitter);
      axi.ar_ready_percent = int'(ar_ready_percent);
      axi.r_valid_percent = int'(r_valid_percent);
      axi.out_of_order = out_of_order;
    endfunction
  endclass

  // What happens in one phase of a scenario, and where its reset point lies
  class tb_phase_item;
    rand int unsigned mutations;
    rand int unsigned fences;
    rand int unsigned far_fences;
    rand int unsigned bursts;       // same-page lookups from several ports in one cycle
    rand int unsigned gap;          // cycles between steps
    rand bit          reset;
    rand int unsigned reset_step;   // the reset follows this step
    rand int unsigned reset_offset;
    rand int unsigned reset_cycles;
    bit               xc_enable;

    constraint c_steps {
      mutations inside {[0:4]};
      fences inside {[0:3]};
      bursts inside {[0:2]};
      gap inside {[10:120]};
      !xc_enable -> far_fences == 0;
      far_fences <= 2;
    }
    constraint c_reset_points {
      reset dist {0 := 3, 1 := 1};
      reset_step <= mutations + fences + bursts;
      reset_offset inside {[0:40]};
      reset_cycles inside {[1:8]};
    }
  endclass

  // FENCE STIMULUS
  typedef enum int {
    FENCE_SCOPE_ADDRESS,        // one virtual page, SFENCE.VMA or HFENCE.VVMA
    FENCE_SCOPE_SPACE,          // one ASID, or one VMID for HFENCE.GVMA
    FENCE_SCOPE_GUEST_ADDRESS,  // HFENCE.GVMA with an address
    FENCE_SCOPE_ALL             // every ASID, or every VMID for HFENCE.GVMA
  } fence_scope_e;

  class tb_fence_item;
    rand fence_e          kind;
    rand fence_scope_e    scope;
    rand int unsigned     scope_weight;
    rand bit              has_addr;
    rand bit              has_asid;
    rand bit              has_vmid;
    rand int unsigned     page;        // page index inside the named range
    rand int unsigned     asid_pick;
    rand int unsigned     vmid_pick;
    rand bit [63:0]       noise;       // carried in operands the fence does not use
    rand int unsigned     core;
    rand int unsigned     gap;         // idle cycles before the fence is raised

    // Operands the fence may name
    bit [63:0]       virtual_base;
    bit [63:0]       guest_base;
    int unsigned     pages;
    bit [ASID_W-1:0] asids[$];
    bit [VMID_W-1:0] vmids[$];
    int unsigned     asid_count;
    int unsigned     vmid_count;
    int unsigned     max_gap;

    constraint c_kind {
      kind inside {FENCE_SFENCE_VMA, FENCE_HFENCE_VVMA, FENCE_HFENCE_GVMA};
    }
    // Weights are drawn through scope_weight, because a dist that an inline
    // constraint contradicts makes randomize() fail in Verilator
    constraint c_scope {
      scope_weight < 10;
      (scope_weight < 4) -> scope == FENCE_SCOPE_ADDRESS;
      (scope_weight inside {[4:6]}) -> scope == FENCE_SCOPE_SPACE;
      (scope_weight inside {[7:8]}) -> scope == FENCE_SCOPE_GUEST_ADDRESS;
      (scope_weight == 9) -> scope == FENCE_SCOPE_ALL;
      (scope == FENCE_SCOPE_ADDRESS) -> (has_addr && kind != FENCE_HFENCE_GVMA);
      (scope == FENCE_SCOPE_GUEST_ADDRESS) -> (has_addr && kind == FENCE_HFENCE_GVMA);
      (scope == FENCE_SCOPE_SPACE) -> (!has_addr && (kind == FENCE_HFENCE_GVMA ? has_vmid : has_asid));
      (scope == FENCE_SCOPE_ALL) -> (!has_addr && (kind == FENCE_HFENCE_GVMA ? !has_vmid : !has_asid));
    }
    // HFENCE.VVMA always names the core's VMID, SFENCE.VMA never names one
    constraint c_operands {
      (kind == FENCE_SFENCE_VMA) -> !has_vmid;
      (kind == FENCE_HFENCE_VVMA) -> has_vmid;
      (kind == FENCE_HFENCE_GVMA) -> !has_asid;
    }
    constraint c_contexts {
      page < pages;
      asid_pick < asid_count;
      vmid_pick < vmid_count;
    }
    constraint c_issue {
      core < NUM_CORES;
      gap <= max_gap;
    }

    function new();
      virtual_base = 64'h0000_0000_1000_0000;
      guest_base = 64'h0000_0000_1000_0000;
      pages = 1;
      asids.push_back('0);
      vmids.push_back('0);
      max_gap = 0;
    endfunction

    function void pre_randomize();
      asid_count = asids.size();
      vmid_count = vmids.size();
    endfunction

    function fence_t item();
      fence_t fence;
      fence.kind = kind;
      fence.has_addr = has_addr;
      fence.addr = has_addr ? (kind == FENCE_HFENCE_GVMA ? guest_base : virtual_base) + (64'(page) << 12)
                            : noise;
      fence.has_asid = has_asid;
      fence.asid = has_asid ? asids[asid_pick] : noise[63:48];
      fence.has_vmid = has_vmid;
      fence.vmid = has_vmid ? vmids[vmid_pick] : noise[47:34];
      return fence;
    endfunction
  endclass

  // CORNER-CASE STIMULUS
  typedef enum int {
    MISALIGNED_FIRST_V0,
    MISALIGNED_FIRST_VS,
    MISALIGNED_GUEST_IMPLICIT,
    MISALIGNED_GUEST_FINAL
  } misaligned_stage_e;

  // A superpage with a PPN bit set below its size, in one stage
  class tb_misaligned_item;
    rand misaligned_stage_e stage;
    rand int unsigned       level;
    rand int unsigned       ppn_bit;     // the stray bit of the PPN
    rand int unsigned       region;      // 1 GiB region of the lookup
    rand bit [11:0]         table_index; // PTE index the implicit read lands on

    constraint c_superpage {
      level inside {1, 2};
      ppn_bit < LEVEL_VPN_W * level;
    }
    constraint c_place {
      region inside {[1:200]};
      table_index < 512;
    }
  endclass

  // A guest superpage over smaller host pages, each with its own frame
  class tb_split_item;
    rand int unsigned guest_level;
    rand int unsigned host_level;
    rand int unsigned pieces;            // host pages mapped
    rand int unsigned missing_percent;   // pieces left unmapped
    rand int unsigned readonly_percent;
    rand int unsigned frame_stride;
    rand int unsigned region;

    constraint c_levels {
      guest_level inside {1, 2};
      host_level < guest_level;
    }
    constraint c_pieces {
      pieces inside {[32:512]};
      missing_percent inside {[0:15]};
      readonly_percent inside {[0:30]};
      frame_stride inside {[1:600]};
      frame_stride % 2 == 1;
      region inside {[1:6]};
    }
  endclass

  // A leaf changed and fenced a few cycles after a walk read it
  class tb_race_item;
    rand int unsigned delay;
    rand int unsigned ports;
    rand int unsigned first_port;
    rand int unsigned page;          // 4 KiB page inside the leaf
    rand bit          by_address;
    rand int unsigned core;
    int unsigned      pages;

    // The caller names the delay's range in turn, because weights drawn
    // through a variable left the shortest delay empty in Verilator
    int unsigned      delay_class;
    constraint c_delay {
      (delay_class == 0) -> delay == 0;
      (delay_class == 1) -> delay inside {[1:4]};
      (delay_class == 2) -> delay inside {[5:16]};
    }
    constraint c_lookups {
      ports inside {[1:4]};
      first_port < NUM_PORTS;
      page < pages;
      core < NUM_CORES;
    }
  endclass

  // Global and non-global pages of one ASID under a fence of that ASID
  class tb_global_item;
    rand bit          guest;
    rand bit          change_global;
    rand bit          change_local;
    rand bit          by_address;
    rand int unsigned page;
    rand int unsigned core;
    int unsigned      pages;

    constraint c_change {
      change_global dist {0 := 1, 1 := 1};
      change_local dist {0 := 1, 1 := 3};
      by_address dist {0 := 3, 1 := 1};
    }
    constraint c_operands {
      page < pages;
      core < NUM_CORES;
    }
  endclass

  // Ports of a burst: different cores, presented in one cycle
  class tb_burst_item;
    rand int unsigned ports;
    rand int unsigned first_port;
    rand int unsigned stride;

    constraint c_ports {
      ports inside {[2:6]};
      first_port < NUM_PORTS;
      stride inside {2, 3, 5, 7};
    }
  endclass

  // Corner-case steps of one phase
  class tb_corner_phase;
    rand int unsigned races;
    rand int unsigned global_rounds;
    rand int unsigned bursts;

    constraint c_steps {
      races inside {[2:6]};
      global_rounds inside {[0:2]};
      bursts inside {[2:6]};
    }
  endclass

  // WALK MONITOR
  // Follows the misses the tracker takes from the banks, the walks it starts
  // at the walker pool and the answers that leave it, by page and context.
  // Misses on one page that meet while its walk is in flight must share that
  // walk, and a walk needs a miss taken since the page's last walk started.
  // A broadcast that may cover the page, or a dropped fill, lets it walk again.
  localparam int WATCH_CYCLES = 200;  // from a burst to its misses at the tracker
  localparam int DECIDE_CYCLES = 2;  // from the tracker's intake of a miss to its decision

  typedef struct {
    longint unsigned key;
    longint unsigned cycle;
    bit              opened;  // the miss started the page's wait for a walk
  } walk_join_t;

  typedef struct {
    bit              in_flight;      // a walk started and its answer has not left
    bit              waiting;        // a miss taken since the last walk started, none in flight
    bit              late;           // misses joined a taken answer and wait for it to be offered again
    int              held;           // misses that may wait in the pending queue of a full tracker
    int              burst_held;     // of them, misses of a burst that is watched
    bit              excused;        // a broadcast that may cover the page, or a dropped fill
    longint unsigned walk_cycle;
    longint unsigned miss_cycle;
    longint unsigned answer_cycle;   // the scheduler took the page's last answer
    longint unsigned fill_cycle;     // a written fill report of the page
    int unsigned     cores;          // cores whose misses the current walk serves
    bit              watch;          // count the next walk of the page apart
    longint unsigned watch_cycle;
    int unsigned     watch_cores;
    int              walks;
    int              misses;
    ctx_t            ctx;
    bit [VPN_W-1:0]  vpn;
  } walk_page_t;

  function automatic longint unsigned walk_key(ctx_t ctx, bit [VPN_W-1:0] vpn);
    return page_key(ctx, {14'd0, vpn, 12'd0});
  endfunction

  // A broadcast may cover a walk of this page under any leaf size, with G
  // set or not, and every HFENCE.GVMA of its VMID overtakes it
  function automatic bit walk_may_cover(fence_t fence, ctx_t ctx, bit [VPN_W-1:0] vpn);
    scope_t scope;
    if (fence.kind == FENCE_HFENCE_GVMA) return ctx.v && (!fence.has_vmid || fence.vmid == ctx.vmid);
    if (ctx.v && fence.kind == FENCE_HFENCE_VVMA && ctx.s1_mode == MODE_BARE)
      return !fence.has_vmid || fence.vmid == ctx.vmid;
    scope.space = ctx.v ? SPACE_VS : SPACE_S1;
    scope.base = {fence.addr[63:50], vpn, 12'd0};
    scope.asid = ctx.asid;
    scope.vmid = ctx.vmid;
    for (int level = 0; level < 4; level++)
      for (int leaf = 0; leaf < 2; leaf++)
        for (int global_page = 0; global_page < 2; global_page++) begin
          scope.level = level;
          scope.leaf = 1'(leaf);
          scope.global_page = 1'(global_page);
          if (fence_covers(fence, scope)) return 1;
        end
    return 0;
  endfunction

  class tb_walk_monitor;
    tb_scoreboard    sb;
    bit              enforce;  // rule breaks fail the test, else they are only counted
    walk_page_t      pages[longint unsigned];
    longint unsigned entry_key[TRACKER_ENTRIES];
    bit              entry_used[TRACKER_ENTRIES];
    bit              entry_dropped[TRACKER_ENTRIES];  // its fill was dropped, so its next walk is excused
    walk_join_t      joins_undecided[$];  // misses taken after their page's last walk started
    longint unsigned decide_cycle;
    int              busy;     // pages with a walk in flight or a miss waiting, at least the entries in use
    int              misses;
    int              walks;
    int              answers;
    int              joins;          // misses that met a walk in flight or a miss waiting for one
    int              held_walks;     // walks of misses that waited through an earlier walk of their page
    int              overlaps;       // second walk of a page while one is in flight
    int              orphans;        // walk with no miss since the page's last walk
    int              split_bursts;   // bursts of two cores in one cycle walked more than once
    int              excused_walks;
    int              late_queued;    // joins decided after the answer was taken, while a miss waited
    int              late_joins;     // misses taken after the answer left that joined it
    int              dropped_fills;
    int              broadcasts;
    int              shared_walks;   // walks that served misses of two or more cores
    int              watched_walks;
    int              watched_shared;

    function new(tb_scoreboard sb);
      this.sb = sb;
    endfunction

    function void abandon();
      pages.delete();
      foreach (entry_used[i]) entry_used[i] = 0;
      foreach (entry_dropped[i]) entry_dropped[i] = 0;
      joins_undecided.delete();
      busy = 0;
    endfunction

    function void rule(string message);
      if (enforce) sb.fail(message);
      else $display("walk monitor (not enforced): %s", message);
    endfunction

    function void touch_page(longint unsigned key, ctx_t ctx, bit [VPN_W-1:0] vpn);
      if (!pages.exists(key)) begin
        walk_page_t page;
        page.in_flight = 0;
        page.waiting = 0;
        page.late = 0;
        page.held = 0;
        page.burst_held = 0;
        page.excused = 0;
        page.walk_cycle = 0;
        page.miss_cycle = 0;
        page.answer_cycle = 0;
        page.fill_cycle = 0;
        page.cores = 0;
        page.watch = 0;
        page.watch_cycle = 0;
        page.watch_cores = 0;
        page.walks = 0;
        page.misses = 0;
        page.ctx = ctx;
        page.vpn = vpn;
        pages[key] = page;
      end
    endfunction

    function bit page_busy(longint unsigned key);
      return pages[key].in_flight || pages[key].waiting;
    endfunction

    // A miss taken by the tracker from a bank. A second miss of a page whose
    // walk has not started may wait in the pending queue when the tracker
    // could be full, and then it may be walked on its own.
    function void miss(int port, ctx_t ctx, bit [VPN_W-1:0] vpn, longint unsigned cycle);
      longint unsigned key;
      bit was_busy;
      bit burst;
      key = walk_key(ctx, vpn);
      touch_page(key, ctx, vpn);
      was_busy = page_busy(key);
      misses++;
      pages[key].misses++;
      burst = pages[key].watch && cycle <= pages[key].watch_cycle + WATCH_CYCLES &&
              pages[key].watch_cores[port/2];
      if (pages[key].in_flight) begin
        joins++;
        joins_undecided.push_back('{key: key, cycle: cycle, opened: 0});
      end else if (pages[key].waiting) begin
        joins++;
        if (busy >= TRACKER_ENTRIES) begin
          pages[key].held++;
          if (burst) pages[key].burst_held++;
        end
      end else begin
        if (pages[key].watch && cycle > pages[key].watch_cycle + WATCH_CYCLES) pages[key].watch = 0;
        pages[key].cores = 0;
        pages[key].waiting = 1;
        if (pages[key].answer_cycle > pages[key].walk_cycle)
          joins_undecided.push_back('{key: key, cycle: cycle, opened: 1});
      end
      pages[key].cores |= 1 << (port / 2);
      pages[key].miss_cycle = cycle;
      busy += int'(page_busy(key)) - int'(was_busy);
    endfunction

    function void walk(int entry, ctx_t ctx, bit [VPN_W-1:0] vpn, longint unsigned cycle);
      longint unsigned key;
      bit was_busy;
      key = walk_key(ctx, vpn);
      touch_page(key, ctx, vpn);
      was_busy = page_busy(key);
      walks++;
      pages[key].walks++;
      if (entry_dropped[entry]) begin
        excused_walks++;
      end else if (pages[key].in_flight) begin
        if (pages[key].excused) begin
          excused_walks++;
        end else begin
          overlaps++;
          rule($sformatf("cycle %0d: second walk of page %h (entry %0d) while its walk from cycle %0d is in flight",
                         cycle, vpn, entry, pages[key].walk_cycle));
        end
      end else if (!pages[key].waiting) begin
        if (pages[key].held != 0) begin
          pages[key].held--;
          held_walks++;
          if (pages[key].burst_held != 0) begin
            pages[key].burst_held--;
            split_bursts++;
            rule($sformatf("cycle %0d: page %h walked again (entry %0d) for a miss of a burst of two cores in one cycle",
                           cycle, vpn, entry));
          end
        end else if (pages[key].excused) begin
          excused_walks++;
        end else begin
          orphans++;
          rule($sformatf("cycle %0d: walk of page %h (entry %0d) with no miss taken since its last walk",
                         cycle, vpn, entry));
        end
      end
      pages[key].in_flight = 1;
      pages[key].waiting = 0;
      pages[key].late = 0;
      if (!entry_dropped[entry]) pages[key].excused = 0;
      pages[key].walk_cycle = cycle;
      entry_key[entry] = key;
      entry_used[entry] = 1;
      entry_dropped[entry] = 0;
      busy += int'(page_busy(key)) - int'(was_busy);
    endfunction

    function void answer(int entry, longint unsigned cycle);
      longint unsigned key;
      bit was_busy;
      answers++;
      if (!entry_used[entry] || !pages.exists(entry_key[entry])) return;
      key = entry_key[entry];
      was_busy = page_busy(key);
      if ($countones(pages[key].cores) >= 2) shared_walks++;
      if (pages[key].in_flight && pages[key].watch) begin
        watched_walks++;
        if ($countones(pages[key].cores) >= 2) watched_shared++;
        pages[key].watch = 0;
      end
      pages[key].cores = 0;
      pages[key].in_flight = 0;
      pages[key].answer_cycle = cycle;
      busy += int'(page_busy(key)) - int'(was_busy);
    endfunction

    // Misses whose tracker decision falls in this cycle, once the page's
    // answer was taken. Up to the cycle of the page's fill report a miss
    // joins the taken answer while the tracker's pending queue is empty, and
    // it never walks. With a miss waiting there it goes to the queue and may
    // walk on its own. A miss decided after a written fill report walks.
    // The caller reads the queue from the tracker in this cycle.
    function void decide(longint unsigned cycle, bit pending_waits);
      longint unsigned key;
      bit was_busy;
      bit filling;
      decide_cycle = cycle;
      while (joins_undecided.size() != 0 && joins_undecided[0].cycle + DECIDE_CYCLES <= cycle) begin
        walk_join_t undecided;
        undecided = joins_undecided.pop_front();
        key = undecided.key;
        if (undecided.cycle + DECIDE_CYCLES != cycle) begin
          rule($sformatf("cycle %0d: the miss of page %h taken in cycle %0d was not decided", cycle,
                         pages[key].vpn, undecided.cycle));
          continue;
        end
        was_busy = page_busy(key);
        filling = pages[key].fill_cycle < pages[key].answer_cycle || pages[key].fill_cycle == cycle;
        if (undecided.opened) begin
          // only the last miss of the page, since a later one waits behind it
          if (!pending_waits && filling && !pages[key].in_flight && pages[key].miss_cycle == undecided.cycle) begin
            late_joins++;
            pages[key].waiting = 0;
            pages[key].late = 1;
          end
        end else if (pending_waits && !pages[key].in_flight && pages[key].answer_cycle > undecided.cycle) begin
          late_queued++;
          pages[key].waiting = 1;
        end
        busy += int'(page_busy(key)) - int'(was_busy);
      end
    endfunction

    // Reports come ahead of the decisions of their cycle
    function void fill_report(int entry, bit dropped);
      if (!dropped) begin
        if (entry_used[entry] && pages.exists(entry_key[entry])) pages[entry_key[entry]].fill_cycle = decide_cycle + 1;
        return;
      end
      dropped_fills++;
      if (entry_used[entry]) entry_dropped[entry] = 1;
    endfunction

    function void broadcast(fence_t fence);
      broadcasts++;
      foreach (pages[key])
        if ((pages[key].in_flight || pages[key].waiting || pages[key].late || pages[key].held != 0) &&
            walk_may_cover(fence, pages[key].ctx, pages[key].vpn))
          pages[key].excused = 1;
    endfunction

    // The next walk of the page, if its first miss comes soon, and the cores of the burst
    function void watch(ctx_t ctx, bit [63:0] vaddr, int unsigned cores, longint unsigned cycle);
      longint unsigned key;
      key = walk_key(ctx, vaddr[PAGE_OFFSET_W +: VPN_W]);
      touch_page(key, ctx, vaddr[PAGE_OFFSET_W +: VPN_W]);
      pages[key].watch = 1;
      pages[key].watch_cycle = cycle;
      pages[key].watch_cores = cores;
    endfunction

    function void unwatch(ctx_t ctx, bit [63:0] vaddr);
      longint unsigned key;
      key = walk_key(ctx, vaddr[PAGE_OFFSET_W +: VPN_W]);
      if (pages.exists(key)) pages[key].watch = 0;
    endfunction

    function int walks_of(ctx_t ctx, bit [63:0] vaddr);
      longint unsigned key;
      key = walk_key(ctx, vaddr[PAGE_OFFSET_W +: VPN_W]);
      return pages.exists(key) ? pages[key].walks : 0;
    endfunction

    function int misses_of(ctx_t ctx, bit [63:0] vaddr);
      longint unsigned key;
      key = walk_key(ctx, vaddr[PAGE_OFFSET_W +: VPN_W]);
      return pages.exists(key) ? pages[key].misses : 0;
    endfunction

    function string summary();
      return $sformatf({"%0d misses taken, %0d walks, %0d answers, %0d misses joined a walk, ",
                        "%0d walks served two or more cores, %0d walks of misses held through an earlier walk, ",
                        "%0d overlapping walks, %0d walks without a miss, %0d bursts walked apart, ",
                        "%0d excused, %0d joins queued behind a taken answer, ",
                        "%0d misses joined a taken answer, %0d dropped fills, %0d broadcasts"},
                       misses, walks, answers, joins, shared_walks, held_walks, overlaps, orphans,
                       split_bursts, excused_walks, late_queued, late_joins, dropped_fills, broadcasts);
    endfunction
  endclass

endpackage
