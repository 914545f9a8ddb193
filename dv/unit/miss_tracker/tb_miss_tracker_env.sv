// Miss tracker test environment: DUT with L1, walker pool and scheduler models.
module tb_miss_tracker_env
  import hs_pkg::MAX_PORTS, hs_pkg::L1_MSHRS, hs_pkg::VPN_W, hs_pkg::PPN_W, hs_pkg::PORT_W;
  import hs_pkg::MSHR_W, hs_pkg::ASID_W, hs_pkg::VMID_W, hs_pkg::TRACKER_W, hs_pkg::EPOCH_W;
  import hs_pkg::mode_e, hs_pkg::MODE_BARE, hs_pkg::ctx_t, hs_pkg::entry_tag_t, hs_pkg::bank_req_t;
  import hs_pkg::waiters_t, hs_pkg::walk_req_t, hs_pkg::walk_done_t, hs_pkg::walk_ans_t;
  import hs_pkg::walk_result_t, hs_pkg::fill_report_t, hs_pkg::ANSWER_AGE_W, hs_pkg::ANSWER_AGE_LIMIT;
  import hs_pkg::inv_t, hs_pkg::fence_t, hs_pkg::BANK_HISTORY, hs_pkg::PAGE_OFFSET_W, hs_pkg::LEVEL_VPN_W;
  import hs_pkg::FAULT_NONE, hs_pkg::FENCE_SFENCE_VMA, hs_pkg::FENCE_HFENCE_VVMA, hs_pkg::FENCE_HFENCE_GVMA;
#(
    parameter int unsigned NUM_BANKS     = 4,
    parameter int unsigned ENTRIES       = 32,
    parameter int unsigned PENDING_DEPTH = 32,
    parameter int unsigned RUN_CYCLES    = 100000
) (
    output bit          o_done,
    output int unsigned o_passed,
    output int unsigned o_failed
);

  localparam int unsigned PORTS = MAX_PORTS;
  localparam int unsigned MSHRS = L1_MSHRS;
  localparam int unsigned MISS_CAP     = (PORTS * MSHRS < ENTRIES + PENDING_DEPTH) ?
                                         PORTS * MSHRS : ENTRIES + PENDING_DEPTH;
  localparam int unsigned MAX_KEYS = 128;
  localparam int unsigned MAX_CONTEXTS = 16;
  localparam int unsigned ANSWER_BOUND = 30000;  // cycles from the miss to a kept answer
  localparam int unsigned WATCHDOG = RUN_CYCLES + 40000;

  `include "tb_miss_tracker_dut.svh"

  // SCOREBOARD
  int unsigned passed;
  int unsigned failed;

  assign o_passed = passed;
  assign o_failed = failed;
  int unsigned cycle;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("miss_tracker: %m: cycle %0d: %s", cycle, what);
    end
  endtask

  // REFERENCE FUNCTIONS
  typedef logic [VPN_W+$bits(ctx_t)-1:0] key_t;

  function automatic ctx_t model_normalize(ctx_t raw);
    ctx_t clean;
    clean = raw;
    if (raw.s1_mode == MODE_BARE) begin
      clean.asid    = 0;
      clean.s1_root = 0;
    end
    if (raw.v == 1'b0) begin
      clean.g_mode = MODE_BARE;
      clean.vmid   = 0;
      clean.g_root = 0;
    end
    if (raw.v == 1'b1 && raw.g_mode == MODE_BARE) begin
      clean.g_root = 0;
    end
    return clean;
  endfunction

  function automatic key_t model_key(logic [VPN_W-1:0] vpn, ctx_t raw);
    return {vpn, model_normalize(raw)};
  endfunction

  function automatic entry_tag_t model_tag(key_t key);
    entry_tag_t             tag;
    ctx_t                   ctx;
    logic       [VPN_W-1:0] vpn;
    {vpn, ctx}  = key;
    tag.vpn     = vpn;
    tag.v       = ctx.v;
    tag.vs_bare = (ctx.v == 1'b1) && (ctx.s1_mode == MODE_BARE);
    tag.asid    = (ctx.s1_mode == MODE_BARE) ? '0 : ctx.asid;
    tag.vmid    = (ctx.v == 1'b1) ? ctx.vmid : '0;
    return tag;
  endfunction

  // Coverage of a held answer, from the fill report rules of the
  // specification. A fault is compared at the region that the PTE where its
  // walk stopped maps.
  function automatic bit model_covers(fence_t fence, key_t key, walk_result_t result);
    entry_tag_t tag;
    bit         fault;
    int         size;
    bit         addr_ok;
    bit         asid_ok;
    bit         vmid_ok;
    tag = model_tag(key);
    fault = (result.fault != FAULT_NONE);
    if (fault) begin
      size = LEVEL_VPN_W * int'(result.fault_level);
    end else begin
      size = LEVEL_VPN_W * int'(tag.v ? result.xlate.guest_level : result.xlate.level);
    end
    addr_ok = !fence.has_addr ||
        ((VPN_W'(fence.addr >> PAGE_OFFSET_W) >> size) == (tag.vpn >> size));
    asid_ok = !fence.has_asid || (!(result.xlate.is_global && !fault) && fence.asid == tag.asid);
    vmid_ok = !fence.has_vmid || (fence.vmid == tag.vmid);
    case (fence.kind)
      FENCE_SFENCE_VMA:  return !tag.v && asid_ok && addr_ok;
      FENCE_HFENCE_VVMA: return tag.v && vmid_ok && asid_ok && addr_ok;
      FENCE_HFENCE_GVMA: return tag.v && vmid_ok;
      default:           return 1'b1;
    endcase
  endfunction

  function automatic logic [PPN_W-1:0] key_hash(key_t key);
    logic [PPN_W-1:0] hash;
    hash = 44'h5a5_a5a5_a5a5;
    for (int chunk = 0; chunk < $bits(key_t); chunk += 32) begin
      hash = {hash[PPN_W-8:0], hash[PPN_W-1:PPN_W-7]} ^ PPN_W'(key >> chunk) ^ PPN_W'(chunk * 977);
    end
    return hash;
  endfunction

  // L1 MODEL
  typedef enum {
    MISS_IDLE,      // MSHR free
    MISS_QUEUED,    // in a bank miss queue
    MISS_WAITING,   // taken by the tracker, no answer in flight
    MISS_ANSWERED,  // in an answer whose fill report has not come
    MISS_RELEASING  // answered, MSHR not yet free
  } miss_state_e;

  miss_state_e             miss_state     [    PORTS] [MSHRS];
  key_t                    miss_key       [    PORTS] [MSHRS];
  int unsigned             miss_taken_at  [    PORTS] [MSHRS];
  int unsigned             miss_release_at[    PORTS] [MSHRS];
  int unsigned             miss_answers   [    PORTS] [MSHRS];
  int unsigned             outstanding;

  bank_req_t               bank_queue     [NUM_BANKS] [    $];
  int                      last_bank;

  // KEY SET, redrawn in phases
  logic        [VPN_W-1:0] key_vpn        [ MAX_KEYS];
  ctx_t                    key_ctx        [ MAX_KEYS];
  int unsigned             key_count;

  // WALKER POOL MODEL
  typedef enum {
    ENTRY_IDLE,
    ENTRY_WALKING,
    ENTRY_DONE,
    ENTRY_FILLING,
    ENTRY_RESTING,   // fill kept, may be offered again to misses that joined after the take
    ENTRY_REQUEUED
  } entry_state_e;

  entry_state_e entry_state[ENTRIES];
  key_t entry_key[ENTRIES];
  walk_done_t entry_done[ENTRIES];
  waiters_t entry_waiters[ENTRIES];  // waiters of the answer in flight, or of the dropped one
  bit entry_has_dropped[ENTRIES];
  int unsigned entry_drop_cycle[ENTRIES];
  int unsigned entry_age[ENTRIES];  // broadcasts not yet applied by the snoop, saturating
  logic [EPOCH_W-1:0] entry_epoch[ENTRIES];
  bit entry_snooped[ENTRIES];  // a broadcast covered it in the snoop
  bit entry_stale[ENTRIES];  // a broadcast since the walk-done covers it
  bit first_walk_open[ENTRIES];  // walked from a new allocation, answer not yet taken
  logic [EPOCH_W-1:0] offer_epoch;

  // BROADCAST MODEL
  // The snoop compares a broadcast one cycle after it arrives, with the
  // answers held then, and applies it in the next cycle.
  typedef struct {
    bit                 valid;
    fence_t             fence;
    logic [EPOCH_W-1:0] epoch;
    bit                 held[ENTRIES];
  } snoop_stage_t;

  typedef struct {
    int unsigned        entry;
    logic [EPOCH_W-1:0] epoch;
    int unsigned        age;
    int unsigned        due;
  } fill_check_t;

  logic [EPOCH_W-1:0] engine_epoch;
  snoop_stage_t snoop_compare;
  snoop_stage_t snoop_apply;
  fence_t fence_log[$];  // recent broadcasts, newest last
  logic [EPOCH_W-1:0] epoch_log[$];
  fill_check_t fill_checks[$];
  bit answer_held;  // the answer on offer was not taken in the last cycle

  bit context_busy[MAX_CONTEXTS];
  int unsigned context_entry[MAX_CONTEXTS];
  int unsigned context_done_at[MAX_CONTEXTS];
  int unsigned done_queue[$];

  // SCHEDULER MODEL
  typedef struct {
    int unsigned due;
    int unsigned bank;
    int unsigned entry;
    bit          dropped;
  } report_plan_t;

  report_plan_t report_plans            [    $];

  // RANDOM KNOBS
  int unsigned  miss_rate;
  int unsigned  contexts;
  int unsigned  walk_latency;
  int unsigned  walk_ready_rate;
  int unsigned  answer_ready_rate;
  int unsigned  drop_rate;
  int unsigned  report_slack;
  int unsigned  raw_ctx_rate;
  int unsigned  hot_key_rate;
  int unsigned  broadcast_rate;

  // COVERAGE COUNTS
  int unsigned  misses_taken;
  int unsigned  misses_answered;
  int unsigned  coalesced_answers;
  int unsigned  drops;
  int unsigned  multi_report_cycles;
  int unsigned  full_cycles;
  int unsigned  pending_cycles;
  int unsigned  pending_max;
  int unsigned  same_cycle_races;
  int unsigned  both_lanes_free;
  int unsigned  retry_joins_offered;
  int unsigned  rewalk_order_checks;
  int unsigned  resets_seen;
  int unsigned  first_cycle_takes;
  int unsigned  ages_grown_on_offer;
  int unsigned  ages_grown_before_offer;
  int unsigned  offers_at_limit;
  int unsigned  expiries;
  int unsigned  snoop_covers_done;
  int unsigned  snoop_covers_offered;
  int unsigned  snoop_passes;
  int unsigned  offered_passes;
  int unsigned  page_walk_checks;
  int unsigned  epochs_moved_on_offer;
  int unsigned  fault_covers;
  int unsigned  reoffers;
  int unsigned  rest_walks;
  int unsigned  global_passes;
  int unsigned  fills_kept_old;
  int unsigned  fills_dropped_history;
  int unsigned  fence_mode;
  int unsigned  reset_left;
  int unsigned  next_reset;
  bit           first_after_reset;
  bit           draining;
  int unsigned  last_take               [PORTS] [MSHRS];

  // PHASES
  task automatic new_key_set();
    int unsigned contexts_in_set;
    ctx_t        base            [4];
    contexts_in_set = $urandom_range(3, 1);
    for (int index = 0; index < 4; index++) begin
      base[index]         = ctx_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      base[index].s1_mode = mode_e'($urandom_range(2));
      base[index].g_mode  = mode_e'($urandom_range(2));
    end
    key_count = ($urandom_range(1) == 1) ? $urandom_range(10, 2) : $urandom_range(MAX_KEYS, 40);
    for (int index = 0; index < int'(key_count); index++) begin
      key_vpn[index] = VPN_W'($urandom_range(255));
      key_ctx[index] = base[$urandom_range(contexts_in_set-1)];
      // Keys that differ only in an ASID under a Bare first stage are one key.
      if ($urandom_range(3) == 0) begin
        key_ctx[index].asid = ASID_W'($urandom_range(1));
      end
    end
  endtask

  // Fences aim at the key set, so that they cover some held answers and miss
  // others by address, ASID, VMID, kind or size.
  function automatic fence_t random_fence();
    fence_t                  fence;
    int unsigned             index;
    ctx_t                    ctx;
    logic        [VPN_W-1:0] vpn;
    index = $urandom_range(key_count - 1);
    ctx   = model_normalize(key_ctx[index]);
    vpn   = key_vpn[index];
    fence = fence_t'({4{$urandom()}});
    if (fence_mode == 1) begin
      fence.kind     = FENCE_HFENCE_GVMA;
      fence.has_addr = 1'b0;
      fence.has_asid = 1'b0;
      fence.has_vmid = 1'b0;
      return fence;
    end
    fence.kind = hs_pkg::fence_e'($urandom_range(2));
    if (fence_mode == 2) begin
      fence.kind     = hs_pkg::fence_e'($urandom_range(1));
      fence.has_addr = 1'b1;
    end
    case ($urandom_range(
        3
    ))
      0: vpn = vpn ^ VPN_W'(1 << $urandom_range(LEVEL_VPN_W * 3 - 1));
      1: vpn = VPN_W'($urandom_range(255));
      default: ;
    endcase
    fence.addr = 64'(vpn) << PAGE_OFFSET_W;
    fence.asid = ($urandom_range(3) != 0) ? ctx.asid : ASID_W'($urandom_range(1));
    fence.vmid = ($urandom_range(3) != 0) ? ctx.vmid : VMID_W'($urandom_range(1));
    return fence;
  endfunction

  task automatic new_phase();
    miss_rate         = $urandom_range(60, 2);
    contexts          = $urandom_range(MAX_CONTEXTS, 1);
    walk_latency      = ($urandom_range(1) == 1) ? $urandom_range(20, 1) : $urandom_range(400, 50);
    walk_ready_rate   = $urandom_range(100, 30);
    answer_ready_rate = ($urandom_range(3) == 0) ? $urandom_range(4, 1) : $urandom_range(100, 10);
    drop_rate         = $urandom_range(3) == 0 ? 0 : $urandom_range(30);
    report_slack      = $urandom_range(4);
    raw_ctx_rate      = $urandom_range(50);
    hot_key_rate      = ($urandom_range(2) == 0) ? $urandom_range(50, 10) : 0;
    case ($urandom_range(
        3
    ))
      0: broadcast_rate = 0;
      1: broadcast_rate = $urandom_range(3, 1);
      2: broadcast_rate = $urandom_range(15, 5);
      default: broadcast_rate = $urandom_range(50, 20);
    endcase
    fence_mode = $urandom_range(2);
    new_key_set();
  endtask

  task automatic reset_models();
    for (int port = 0; port < PORTS; port++) begin
      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        miss_state[port][mshr] = MISS_IDLE;
      end
    end
    outstanding = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_queue[bank].delete();
    end
    last_bank = NUM_BANKS - 1;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      entry_state[entry]       = ENTRY_IDLE;
      entry_has_dropped[entry] = 1'b0;
      entry_age[entry]         = 0;
      entry_epoch[entry]       = '0;
      entry_snooped[entry]     = 1'b0;
      entry_stale[entry]       = 1'b0;
      first_walk_open[entry]   = 1'b0;
    end
    answer_held         = 1'b0;
    engine_epoch        = '0;
    snoop_compare.valid = 1'b0;
    snoop_apply.valid   = 1'b0;
    fence_log.delete();
    epoch_log.delete();
    fill_checks.delete();
    for (int index = 0; index < MAX_CONTEXTS; index++) begin
      context_busy[index] = 1'b0;
    end
    done_queue.delete();
    report_plans.delete();
  endtask

  // L1 SIDE
  function automatic bit port_has_key(int port, key_t key);
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      if (miss_state[port][mshr] != MISS_IDLE && miss_state[port][mshr] != MISS_RELEASING &&
          miss_key[port][mshr] == key) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic generate_misses(input bit force_one);
    for (int port = 0; port < PORTS; port++) begin
      int free_mshr;
      free_mshr = -1;
      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        if (free_mshr < 0 && miss_state[port][mshr] == MISS_IDLE) begin
          free_mshr = mshr;
        end
      end
      if (free_mshr >= 0 && outstanding < MISS_CAP && (force_one || $urandom_range(
              999
          ) < miss_rate)) begin
        int unsigned pick;
        key_t        key;
        bank_req_t   request;
        // A hot key makes one page recur among many, so pending misses join live entries.
        pick = ($urandom_range(99) < hot_key_rate) ? 0 : $urandom_range(key_count - 1);
        key  = model_key(key_vpn[pick], key_ctx[pick]);
        if (!port_has_key(port, key)) begin
          request.port          = PORT_W'(port);
          request.miss.mshr     = MSHR_W'(free_mshr);
          request.miss.prefetch = 1'($urandom());
          request.miss.refetch  = 1'($urandom());
          request.miss.vpn      = key_vpn[pick];
          request.miss.ctx      = key_ctx[pick];
          // Fields that the modes leave unused are scrambled on some misses.
          if ($urandom_range(99) < raw_ctx_rate) begin
            if (request.miss.ctx.s1_mode == MODE_BARE) begin
              request.miss.ctx.s1_root = PPN_W'({$urandom(), $urandom()});
            end
            if (!request.miss.ctx.v) begin
              request.miss.ctx.vmid   = VMID_W'($urandom());
              request.miss.ctx.g_mode = mode_e'($urandom_range(2));
            end
          end
          miss_state[port][free_mshr] = MISS_QUEUED;
          miss_taken_at[port][free_mshr] = cycle;
          miss_key[port][free_mshr] = key;
          miss_answers[port][free_mshr] = 0;
          outstanding++;
          bank_queue[32'(key_vpn[pick])%NUM_BANKS].push_back(request);
          force_one = 1'b0;
        end
      end
    end
  endtask

  // Answers that the snoop follows: done, on offer, taken, or kept at the
  // bank and possibly offered again to misses that joined after the take.
  function automatic bit entry_held(int unsigned entry);
    return entry_state[entry] == ENTRY_DONE || entry_state[entry] == ENTRY_FILLING ||
        entry_state[entry] == ENTRY_RESTING;
  endfunction

  // CHECKS AT THE CLOCK EDGE
  task automatic check_intake();
    int expected_bank;
    expected_bank = -1;
    for (int step = 1; step <= int'(NUM_BANKS); step++) begin
      int bank;
      bank = (last_bank + step) % NUM_BANKS;
      if (expected_bank < 0 && miss_valid[bank]) begin
        expected_bank = bank;
      end
    end
    if (expected_bank < 0) begin
      check(miss_ready == '0, "ready with no miss offered");
      return;
    end
    check(miss_ready == (NUM_BANKS'(1) << expected_bank), $sformatf(
          "miss ready %b, round robin expects bank %0d", miss_ready, expected_bank));
    if (miss_ready[expected_bank]) begin
      bank_req_t request;
      request = bank_queue[expected_bank].pop_front();
      check(request == miss[expected_bank], "bank payload differs from its queue");
      check(miss_state[request.port][request.miss.mshr] == MISS_QUEUED, "taken miss not queued");
      miss_state[request.port][request.miss.mshr]    = MISS_WAITING;
      miss_taken_at[request.port][request.miss.mshr] = cycle;
      last_bank = expected_bank;
      misses_taken++;
      if (first_after_reset) begin
        first_cycle_takes++;
      end
    end
  endtask

  function automatic bit key_is_waiting(key_t key);
    for (int port = 0; port < PORTS; port++) begin
      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        if (miss_state[port][mshr] == MISS_WAITING && miss_key[port][mshr] == key) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  task automatic check_walk_request();
    int unsigned entry;
    int          free_context;
    key_t        key;
    bit          from_rest;
    entry = 32'(walk_req.entry);
    key   = {walk_req.vpn, walk_req.ctx};
    check(entry < ENTRIES, "walk request entry out of range");
    if (entry >= ENTRIES) begin
      return;
    end
    check(key == model_key(walk_req.vpn, walk_req.ctx), "walk request context not normalized");
    // A resting entry walks its own page again after a covering broadcast,
    // when misses joined it after its answer was taken, or is allocated
    // anew, for its own page or another. The model cannot tell the first
    // from a new allocation for the same page, so it checks neither.
    from_rest = 1'b0;
    if (entry_state[entry] == ENTRY_RESTING) begin
      if (key == entry_key[entry]) begin
        from_rest = 1'b1;
        rest_walks++;
      end else begin
        entry_state[entry] = ENTRY_IDLE;
      end
    end
    if (!from_rest)
    check(entry_state[entry] == ENTRY_IDLE || entry_state[entry] == ENTRY_REQUEUED, $sformatf(
          "walk request for entry %0d in model state %s", entry, entry_state[entry].name()));
    check(key_is_waiting(key), "walk request for a key that no miss waits on");
    if (entry_state[entry] == ENTRY_REQUEUED) begin
      check(key == entry_key[entry], "walk again with another key");
      // Entries sent back by dropped fills go out oldest first, ties by index.
      for (int other = 0; other < ENTRIES; other++) begin
        if (other != int'(entry) && entry_state[other] == ENTRY_REQUEUED) begin
          check(
              entry_drop_cycle[other] > entry_drop_cycle[entry] ||
                (entry_drop_cycle[other] == entry_drop_cycle[entry] && other > int'(entry)),
              $sformatf("entry %0d walks before older entry %0d", entry, other));
          rewalk_order_checks++;
        end
      end
    end
    // One walk per page: a new entry never walks a key whose first walk
    // is still in flight or on offer in another entry.
    if (entry_state[entry] == ENTRY_IDLE) begin
      for (int other = 0; other < ENTRIES; other++) begin
        if (other != int'(entry) && first_walk_open[other] && entry_key[other] == key) begin
          check(1'b0, $sformatf("entry %0d walks a page that entry %0d walks", entry, other));
        end
      end
      first_walk_open[entry] = 1'b1;
      page_walk_checks++;
    end
    entry_state[entry] = ENTRY_WALKING;
    entry_key[entry]   = key;
    free_context       = -1;
    for (int index = 0; index < int'(contexts); index++) begin
      if (free_context < 0 && !context_busy[index]) begin
        free_context = index;
      end
    end
    check(free_context >= 0, "walk request taken with no free context");
    if (free_context >= 0) begin
      context_busy[free_context]    = 1'b1;
      context_entry[free_context]   = entry;
      context_done_at[free_context] = cycle + $urandom_range(walk_latency, 1);
    end
  endtask

  task automatic check_answer();
    int unsigned entry;
    bit          any;
    int unsigned count;
    entry = 32'(walk_ans.entry);
    check(entry < ENTRIES, "answer entry out of range");
    if (entry >= ENTRIES) begin
      return;
    end
    if (entry_state[entry] == ENTRY_RESTING) begin
      reoffers++;
    end
    check(entry_state[entry] == ENTRY_DONE || entry_state[entry] == ENTRY_RESTING, $sformatf(
          "answer for entry %0d in model state %s", entry, entry_state[entry].name()));
    fill_checks.push_back('{entry: entry, epoch: walk_ans.epoch, age: 32'(walk_ans.age),
                          due: cycle + 1});
    check(walk_ans.result == entry_done[entry].result, "answer result is not the walk's");
    check(walk_ans.result.xlate.ppn == key_hash(entry_key[entry]),
          "answer result is for another key");
    check(walk_ans.tag == model_tag(entry_key[entry]), "answer tag");
    any   = 1'b0;
    count = 0;
    for (int port = 0; port < PORTS; port++) begin
      if (walk_ans.waiters.valid[port]) begin
        int unsigned mshr;
        mshr = 32'(walk_ans.waiters.mshr[port]);
        any  = 1'b1;
        count++;
        check(miss_state[port][mshr] == MISS_WAITING, $sformatf(
              "waiter port %0d mshr %0d in state %s", port, mshr, miss_state[port][mshr].name()));
        check(miss_key[port][mshr] == entry_key[entry], $sformatf(
              "waiter port %0d mshr %0d has another key", port, mshr));
        check(miss_taken_at[port][mshr] < cycle, "waiter answered in the cycle it was taken");
        miss_state[port][mshr] = MISS_ANSWERED;
        last_take[port][mshr]  = entry;
      end
      if (entry_has_dropped[entry] && entry_waiters[entry].valid[port]) begin
        check(
            walk_ans.waiters.valid[port] &&
              walk_ans.waiters.mshr[port] == entry_waiters[entry].mshr[port],
            $sformatf("waiter port %0d lost after a dropped fill", port));
      end
    end
    check(any, "answer without waiters");
    if (count > 1) begin
      coalesced_answers++;
    end
    if (u_dut.new_valid_r && u_dut.new_miss_r.key == entry_key[entry]) begin
      same_cycle_races++;
    end
    entry_state[entry]       = ENTRY_FILLING;
    first_walk_open[entry]   = 1'b0;
    entry_waiters[entry]     = walk_ans.waiters;
    entry_has_dropped[entry] = 1'b0;
    report_plans.push_back('{due: cycle + 2 + $urandom_range(report_slack),
                           bank: 32'(walk_ans.tag.vpn) % NUM_BANKS, entry: entry,
                           dropped: ($urandom_range(99) < drop_rate)});
  endtask

  task automatic apply_report(input fill_report_t fill);
    int unsigned entry;
    entry = 32'(fill.entry);
    for (int port = 0; port < PORTS; port++) begin
      if (entry_waiters[entry].valid[port]) begin
        int unsigned mshr;
        mshr = 32'(entry_waiters[entry].mshr[port]);
        check(miss_state[port][mshr] == MISS_ANSWERED && last_take[port][mshr] == entry,
              "report for a waiter not in that answer");
        if (fill.dropped) begin
          miss_state[port][mshr] = MISS_WAITING;
        end else begin
          miss_answers[port][mshr]++;
          check(miss_answers[port][mshr] == 1, "miss answered twice");
          check(cycle - miss_taken_at[port][mshr] <= ANSWER_BOUND, $sformatf(
                "miss answered after %0d cycles", cycle - miss_taken_at[port][mshr]));
          miss_state[port][mshr]      = MISS_RELEASING;
          miss_release_at[port][mshr] = cycle + $urandom_range(8, 2);
          misses_answered++;
        end
      end
    end
    if (fill.dropped) begin
      entry_state[entry]       = ENTRY_REQUEUED;
      entry_has_dropped[entry] = 1'b1;
      entry_drop_cycle[entry]  = cycle;
      drops++;
    end else begin
      entry_state[entry] = ENTRY_RESTING;
    end
  endtask

  task automatic release_mshrs();
    for (int port = 0; port < PORTS; port++) begin
      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        if (miss_state[port][mshr] == MISS_RELEASING && miss_release_at[port][mshr] <= cycle) begin
          miss_state[port][mshr] = MISS_IDLE;
          outstanding--;
        end
      end
    end
  endtask

  function automatic bit all_quiet();
    for (int port = 0; port < PORTS; port++) begin
      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        if (miss_state[port][mshr] != MISS_IDLE) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // START
  initial begin
    o_done                  = 1'b0;
    passed                  = 0;
    failed                  = 0;
    cycle                   = 0;
    misses_taken            = 0;
    misses_answered         = 0;
    coalesced_answers       = 0;
    drops                   = 0;
    multi_report_cycles     = 0;
    full_cycles             = 0;
    pending_cycles          = 0;
    pending_max             = 0;
    same_cycle_races        = 0;
    both_lanes_free         = 0;
    retry_joins_offered     = 0;
    rewalk_order_checks     = 0;
    resets_seen             = 0;
    first_cycle_takes       = 0;
    reset_left              = 3;
    next_reset              = $urandom_range(8000, 3000);
    first_after_reset       = 1'b0;
    draining                = 1'b0;
    rst_n                   = 1'b0;
    miss_valid              = '0;
    miss                    = '0;
    walk_req_ready          = 1'b0;
    walk_done_valid         = 1'b0;
    walk_done               = '0;
    walk_ans_ready          = 1'b0;
    report_valid            = '0;
    report                  = '0;
    inv_valid               = 1'b0;
    ages_grown_on_offer     = 0;
    ages_grown_before_offer = 0;
    offers_at_limit         = 0;
    expiries                = 0;
    snoop_covers_done       = 0;
    snoop_covers_offered    = 0;
    snoop_passes            = 0;
    offered_passes          = 0;
    page_walk_checks        = 0;
    epochs_moved_on_offer   = 0;
    fault_covers            = 0;
    reoffers                = 0;
    rest_walks              = 0;
    global_passes           = 0;
    fills_kept_old          = 0;
    fills_dropped_history   = 0;
    inv                     = '0;
    reset_models();
    new_phase();
  end

  // CYCLE
  always @(posedge clk) begin
    bit check_first;
    bit holding_reset;

    cycle++;
    if (cycle > WATCHDOG && !o_done) begin
      $fatal(1, "miss_tracker: %m: watchdog expired at cycle %0d", cycle);
    end
    check_first = first_after_reset;

    if (!rst_n) begin
      // RESET
      check(miss_ready == '0 && !walk_req_valid && !walk_ans_valid, "a port is open during reset");
      reset_models();
    end else begin
      first_after_reset = check_first;
      // Started from unknown register values, every control output is known
      // once reset has ended.
      check(!$isunknown(miss_ready) && !$isunknown(walk_req_valid) && !$isunknown(walk_ans_valid),
            $sformatf(
            "unknown control output after reset: miss ready %b, walk request %b, answer %b",
            miss_ready,
            walk_req_valid,
            walk_ans_valid
            ));
      check_intake();
      if (check_first) begin
        check(miss_ready != '0, "no miss taken in the first cycle after reset");
      end
      first_after_reset = 1'b0;

      if (walk_req_valid && walk_req_ready) begin
        check_walk_request();
      end

      if (walk_done_valid) begin
        entry_state[walk_done.entry]   = ENTRY_DONE;
        entry_done[walk_done.entry]    = walk_done;
        entry_epoch[walk_done.entry]   = walk_done.epoch;
        entry_snooped[walk_done.entry] = 1'b0;
        entry_stale[walk_done.entry]   = 1'b0;
      end

      // STALE ANSWERS
      // A broadcast from the walk-done cycle on that covers an answer makes
      // it stale, whatever the snoop does with it.
      if (inv_valid) begin
        fence_log.push_back(inv.fence);
        epoch_log.push_back(inv.epoch);
        if (fence_log.size() > 16) begin
          void'(fence_log.pop_front());
          void'(epoch_log.pop_front());
        end
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if ((entry_state[entry] == ENTRY_DONE || entry_state[entry] == ENTRY_FILLING ||
               entry_state[entry] == ENTRY_RESTING) &&
              model_covers(
                  inv.fence, entry_key[entry], entry_done[entry].result
              )) begin
            entry_stale[entry] = 1'b1;
          end
        end
      end

      // AGE OF THE ANSWERS
      // An answer shows the broadcasts since its walk-done and is first
      // offered under the limit. A done entry that reaches the limit before it
      // is offered is walked again, like one whose fill was dropped.
      if (walk_ans_valid && 32'(walk_ans.entry) < ENTRIES) begin
        check(32'(walk_ans.age) == entry_age[walk_ans.entry], $sformatf(
              "answer age %0d, expected %0d", walk_ans.age, entry_age[walk_ans.entry]));
        check(walk_ans.epoch == entry_epoch[walk_ans.entry], $sformatf(
              "answer epoch %0d, expected %0d", walk_ans.epoch, entry_epoch[walk_ans.entry]));
        if (answer_held && walk_ans.epoch != offer_epoch) begin
          epochs_moved_on_offer++;
        end
        offer_epoch = walk_ans.epoch;
        if (!answer_held) begin
          check(32'(walk_ans.age) < ANSWER_AGE_LIMIT, $sformatf(
                "answer first offered at age %0d", walk_ans.age));
        end else if (32'(walk_ans.age) >= ANSWER_AGE_LIMIT) begin
          offers_at_limit++;
        end
      end
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (entry_state[entry] == ENTRY_DONE && !(walk_ans_valid && 32'(walk_ans.entry) == entry)
            && !(walk_done_valid && 32'(walk_done.entry) == entry)) begin
          if (entry_age[entry] >= ANSWER_AGE_LIMIT) begin
            check(entry_snooped[entry], $sformatf(
                  "entry %0d walked again with no broadcast covering its answer", entry));
            entry_state[entry]      = ENTRY_REQUEUED;
            entry_drop_cycle[entry] = cycle;
            expiries++;
          end else if (inv_valid) begin
            ages_grown_before_offer++;
          end
        end
      end
      if (walk_ans_valid && answer_held && inv_valid) begin
        ages_grown_on_offer++;
      end

      if (walk_ans_valid && walk_ans_ready) begin
        check_answer();
      end

      // BANK RULE
      // A taken answer reaches the bank's epoch check in the next cycle. The
      // bank keeps it under the age limit when its history holds every
      // broadcast since its epoch and none covers it. A kept fill must not be
      // stale, and the report says dropped when the rule drops it.
      while (fill_checks.size() != 0 && fill_checks[0].due <= cycle) begin
        fill_check_t               fill;
        logic        [EPOCH_W-1:0] bank_epoch;
        int unsigned               distance;
        bit                        kept;
        fill       = fill_checks.pop_front();
        bank_epoch = (epoch_log.size() != 0) ? epoch_log[$] : '0;
        distance   = 32'(EPOCH_W'(bank_epoch - fill.epoch));
        if (fill.age < ANSWER_AGE_LIMIT) begin
          check(distance <= BANK_HISTORY, $sformatf(
                "fill %0d broadcasts old at the bank with age %0d", distance, fill.age));
        end
        kept = (fill.age < ANSWER_AGE_LIMIT) && (distance <= BANK_HISTORY) &&
            (distance <= fence_log.size());
        for (int back = 1; back <= int'(distance) && kept; back++) begin
          if (model_covers(
                  fence_log[fence_log.size()-back],
                  entry_key[fill.entry],
                  entry_done[fill.entry].result
              )) begin
            kept = 1'b0;
          end
        end
        check(!(kept && entry_stale[fill.entry]), $sformatf(
              "entry %0d: a covered answer passes the bank rule", fill.entry));
        if (kept && distance != 0) begin
          fills_kept_old++;
        end
        // Only a broadcast that covers the answer may send its miss back to walk.
        check(kept || entry_stale[fill.entry], $sformatf(
              "entry %0d: fill dropped at age %0d, %0d broadcasts old, with no broadcast covering it",
              fill.entry, fill.age, distance));
        if (!kept) begin
          fills_dropped_history++;
          foreach (report_plans[index]) begin
            if (report_plans[index].entry == fill.entry) begin
              report_plans[index].dropped = 1'b1;
            end
          end
        end
      end

      if ($countones(report_valid) > 1) begin
        multi_report_cycles++;
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (report_valid[bank]) begin
          apply_report(report[bank]);
        end
      end

      release_mshrs();

      for (int entry = 0; entry < ENTRIES; entry++) begin
        int unsigned age_before;
        age_before = entry_age[entry];
        if (walk_done_valid && 32'(walk_done.entry) == entry) begin
          entry_age[entry] = 32'(inv_valid);
        end else if (inv_valid && entry_age[entry] < (1 << ANSWER_AGE_W) - 1) begin
          entry_age[entry]++;
        end

        // SNOOP
        // A covering broadcast sends a held answer to the maximum age. Any
        // other moves a held answer, on offer or not, to its epoch and takes
        // back its count.
        if (snoop_apply.valid && snoop_apply.held[entry] && entry_held(entry)) begin
          bit on_offer;
          on_offer = walk_ans_valid && 32'(walk_ans.entry) == entry;
          if (model_covers(snoop_apply.fence, entry_key[entry], entry_done[entry].result)) begin
            entry_age[entry]     = (1 << ANSWER_AGE_W) - 1;
            entry_snooped[entry] = 1'b1;
            if (on_offer) begin
              snoop_covers_offered++;
            end else begin
              snoop_covers_done++;
            end
            if (entry_done[entry].result.fault != FAULT_NONE && snoop_apply.fence.has_addr &&
                VPN_W'(snoop_apply.fence.addr >> PAGE_OFFSET_W) != model_tag(entry_key[entry]).vpn) begin
              fault_covers++;
            end
          end else if (age_before < ANSWER_AGE_LIMIT) begin
            entry_age[entry]--;
            entry_epoch[entry] = snoop_apply.epoch;
            snoop_passes++;
            if (on_offer) begin
              offered_passes++;
            end
            if (entry_done[entry].result.xlate.is_global && snoop_apply.fence.has_asid &&
                snoop_apply.fence.asid == model_tag(
                    entry_key[entry]
                ).asid) begin
              global_passes++;
            end
          end
        end
      end

      snoop_apply = snoop_compare;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        snoop_apply.held[entry] = entry_held(entry) &&
            !(walk_done_valid && 32'(walk_done.entry) == entry);
      end
      snoop_compare.valid = inv_valid;
      snoop_compare.fence = inv.fence;
      snoop_compare.epoch = inv.epoch;
      answer_held = walk_ans_valid && !walk_ans_ready;

      // AGE BOUND
      if (cycle % 256 == 0) begin
        for (int port = 0; port < PORTS; port++) begin
          for (int mshr = 0; mshr < MSHRS; mshr++) begin
            if (miss_state[port][mshr] != MISS_IDLE && miss_state[port][mshr] != MISS_RELEASING) begin
              check(cycle - miss_taken_at[port][mshr] <= ANSWER_BOUND, $sformatf(
                    "miss of port %0d mshr %0d unanswered for %0d cycles in state %s",
                    port,
                    mshr,
                    cycle - miss_taken_at[port][mshr],
                    miss_state[port][mshr].name()
                    ));
            end
          end
        end
      end

      // coverage of internal conditions, never used as expected values
      if (u_dut.free == '0) begin
        full_cycles++;
      end
      if (u_dut.pending_count != '0) begin
        pending_cycles++;
      end
      if (u_dut.retry_valid && u_dut.new_valid_r && u_dut.free != '0 && u_dut.pending_count == '0 &&
          u_dut.retry_match == '0 && u_dut.new_match == '0) begin
        both_lanes_free++;
      end
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (u_dut.retry_join[entry] && u_dut.state_r[entry] == 3'd5) begin
          retry_joins_offered++;
        end
      end
      if (32'(u_dut.pending_count) > pending_max) begin
        pending_max = 32'(u_dut.pending_count);
      end
    end

    // RESET CONTROL
    // Resets stop halfway, because a reset abandons every miss and would hide
    // one that the tracker lost shortly before it.
    if (cycle < RUN_CYCLES / 2 && cycle == next_reset) begin
      reset_left = $urandom_range(4, 1);
      resets_seen++;
      next_reset = cycle + $urandom_range(16000, 8000);
    end
    if (cycle >= RUN_CYCLES) begin
      draining = 1'b1;
    end
    if (cycle % 2000 == 0) begin
      new_phase();
    end

    holding_reset = (reset_left != 0);
    if (holding_reset) begin
      reset_left--;
      rst_n <= 1'b0;
    end else begin
      rst_n <= 1'b1;
      first_after_reset = !rst_n && !draining;
    end

    if (holding_reset) begin
      miss_valid      <= '0;
      walk_req_ready  <= 1'b0;
      walk_done_valid <= 1'b0;
      walk_ans_ready  <= 1'b0;
      report_valid    <= '0;
      inv_valid       <= 1'b0;
      inv             <= inv_t'({4{$urandom()}});
      miss            <= {NUM_BANKS{bank_req_t'({6{$urandom()}})}};
    end else begin
      int free_contexts;

      // L1 MISSES
      if (!draining) begin
        generate_misses(first_after_reset);
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        miss_valid[bank] <= (bank_queue[bank].size() != 0);
        miss[bank]       <= (bank_queue[bank].size() != 0) ? bank_queue[bank][0] :
                            bank_req_t'({6{$urandom()}});
      end

      // WALKER POOL
      free_contexts = 0;
      for (int index = 0; index < int'(contexts); index++) begin
        if (!context_busy[index]) begin
          free_contexts++;
        end
      end
      walk_req_ready <= (free_contexts != 0) && ($urandom_range(99) < walk_ready_rate);

      for (int index = 0; index < MAX_CONTEXTS; index++) begin
        if (context_busy[index] && context_done_at[index] <= cycle) begin
          context_busy[index] = 1'b0;
          done_queue.push_back(context_entry[index]);
        end
      end
      if (done_queue.size() != 0) begin
        walk_done_t  done;
        int unsigned entry;
        entry                 = done_queue.pop_front();
        done.entry            = TRACKER_W'(entry);
        done.epoch            = engine_epoch;
        done.result           = walk_result_t'({4{$urandom()}});
        done.result.xlate.ppn = key_hash(entry_key[entry]);
        walk_done_valid <= 1'b1;
        walk_done       <= done;
      end else begin
        walk_done_valid <= 1'b0;
        walk_done       <= walk_done_t'({5{$urandom()}});
      end

      // BROADCASTS, at least two cycles apart
      if (!inv_valid && ($urandom_range(99) < broadcast_rate)) begin
        engine_epoch = engine_epoch + EPOCH_W'(1);
        inv_valid <= 1'b1;
        inv       <= '{epoch: engine_epoch, fence: random_fence()};
      end else begin
        inv_valid <= 1'b0;
        inv       <= inv_t'({4{$urandom()}});
      end

      // SCHEDULER
      walk_ans_ready <= ($urandom_range(99) < answer_ready_rate);
      begin
        logic         [NUM_BANKS-1:0] next_valid;
        fill_report_t [NUM_BANKS-1:0] next_report;
        next_valid = '0;
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          next_report[bank] = fill_report_t'($urandom());
        end
        for (int index = 0; index < report_plans.size(); index++) begin
          int unsigned bank;
          bank = report_plans[index].bank;
          if (report_plans[index].due <= cycle && !next_valid[bank]) begin
            next_valid[bank]          = 1'b1;
            next_report[bank].entry   = TRACKER_W'(report_plans[index].entry);
            next_report[bank].dropped = report_plans[index].dropped;
            report_plans.delete(index);
            index--;
          end
        end
        report_valid <= next_valid;
        report       <= next_report;
      end
    end

    // END OF TEST
    if (draining && rst_n && !holding_reset && all_quiet() && !o_done) begin
      check(misses_answered > 2000, "enough misses answered");
      check(coalesced_answers > 100, "coalesced answers seen");
      check(drops > 50, "dropped fills seen");
      check(full_cycles > 500, "tracker full");
      check(pending_cycles > 500, "pending FIFO in use");
      check(multi_report_cycles > 5, "several fill reports in one cycle");
      check(resets_seen >= 3, "resets in mid-traffic");
      check(first_cycle_takes == resets_seen + 1,
            "a miss taken in the first cycle after each reset");
      check(ages_grown_on_offer > 20, "broadcasts while an answer waits on offer");
      check(ages_grown_before_offer > 20, "broadcasts while an answer waits to be offered");
      check(offers_at_limit > 5, "an answer on offer reaching the age limit");
      check(offered_passes > 20, "broadcasts that move an offered answer forward");
      check(page_walk_checks > 1000, "new walks checked against the pages in flight");
      check(epochs_moved_on_offer > 20, "epochs that advance while the answer waits on offer");
      check(expiries > 20, "done entries walked again at the age limit");
      check(snoop_covers_done > 20, "covering broadcasts before the offer");
      check(snoop_covers_offered > 5, "covering broadcasts on offer");
      check(snoop_passes > 200, "broadcasts that move a done answer forward");
      check(fault_covers > 5, "faults covered by an address fence of another page in their region");
      check(reoffers > 20, "answers offered again to misses that joined after the take");
      check(global_passes > 5, "global answers kept under an ASID fence");
      check(fills_kept_old > 50, "fills older than the bank kept by its history");
      check(fills_dropped_history > 20, "fills dropped by the bank rule");
      $display("miss_tracker: %m: %0d misses, %0d coalesced answers, %0d drops, %0d full cycles",
               misses_answered, coalesced_answers, drops, full_cycles);
      $display(
          "miss_tracker: pending in use %0d cycles, at most %0d, %0d same-cycle races, %0d order checks, %0d resets",
          pending_cycles, pending_max, same_cycle_races, rewalk_order_checks, resets_seen);
      $display(
          "miss_tracker: %0d cycles with both lanes missing and a free entry, %0d pending joins to an offered answer",
          both_lanes_free, retry_joins_offered);
      $display(
          "miss_tracker: ages grown %0d times on offer and %0d before, %0d offers at the limit, %0d walked again at the limit",
          ages_grown_on_offer, ages_grown_before_offer, offers_at_limit, expiries);
      $display(
          "miss_tracker: snoop covered %0d done and %0d offered answers (%0d faults), passed %0d (%0d global), bank kept %0d older fills and dropped %0d",
          snoop_covers_done, snoop_covers_offered, fault_covers, snoop_passes, global_passes,
          fills_kept_old, fills_dropped_history);
      $display(
          "miss_tracker: %0d passes on offer, %0d epochs moved on offer, %0d new walks checked against the pages in flight",
          offered_passes, epochs_moved_on_offer, page_walk_checks);
      $display("miss_tracker: %0d answers offered again, %0d walked again after a kept fill",
               reoffers, rest_walks);
      o_done = 1'b1;
    end
  end

endmodule
