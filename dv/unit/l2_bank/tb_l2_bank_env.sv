// One L2 bank under random lookups, fills, invalidations and resets, checked against a reference model.
module tb_l2_bank_env
  import hs_pkg::*;
#(
  parameter string       NAME       = "small",
  parameter int unsigned SETS       = 8,
  parameter int unsigned SUPERPAGES = 4,
  parameter int unsigned MISS_DEPTH = 3,
  parameter int unsigned HISTORY    = 4,
  parameter int unsigned CYCLES     = 20000
) (
  input  logic i_clk,
  output logic o_done,
  output int   o_passed,
  output int   o_failed
);

  localparam int unsigned BANKS     = 4;
  localparam int unsigned WAYS      = 4;
  localparam int unsigned HOME_BANK = 2;
  localparam int unsigned BANK_W    = 2;
  localparam int unsigned SET_W     = $clog2(SETS);
  localparam int unsigned CONTEXTS  = 6;
  localparam int unsigned UPPERS    = 5;
  // Broadcasts that a fill can meet uncounted by its age: the history less
  // the counted ones that still pass.
  localparam int unsigned ALLOWANCE = HISTORY - (ANSWER_AGE_LIMIT - 1);
  localparam int unsigned MAX_AGE   = (1 << ANSWER_AGE_W) - 1;

  `include "tb_l2_bank_dut.svh"

  // REFERENCE MODEL STATE
  // Written from the bank's rules: hits select the lowest 4 KiB way, then the
  // lowest superpage entry. Fills replace the entry that their own tag hits,
  // else the lowest empty one, else the tree pseudo-LRU way or the rotating
  // superpage victim. Entries an invalidation covers are gone from the cycle
  // after its broadcast, and fills it covers are not cached until its
  // acknowledge. A fill is checked in the cycle after it is taken. One of
  // the current epoch is kept. An older one is kept only when every broadcast
  // after its epoch is among the last HISTORY before this cycle, or is this
  // cycle's own, and none of them covers it. A fault follows the global rule
  // of a translation. An address fence covers it only when a first-stage PTE
  // decides it, and only inside the region of its stopping PTE.
  typedef struct {
    bit         valid;
    entry_tag_t tag;
    xlate_t     xlate;
  } model_entry_t;

  model_entry_t       model_ways   [SETS][WAYS];
  bit [2:0]           model_lru    [SETS];
  model_entry_t       model_sp     [SUPERPAGES];
  bit                 sp_valid_before[SUPERPAGES];  // before the removal of this cycle
  bit                 sp_choice_before;
  int                 model_sp_next;
  logic [EPOCH_W-1:0] model_epoch;
  bit                 fence_out;
  int                 fence_cycle;
  fence_t             fence_now;
  int                 fence_fills;
  int                 miss_count;
  fence_t             model_history[$];  // broadcasts since reset, newest last

  typedef struct {
    int        cycle;
    bank_rsp_t rsp;
  } expected_rsp_t;

  typedef struct {
    int           cycle;
    fill_report_t report;
  } expected_report_t;

  expected_rsp_t    expected_rsps    [$];
  expected_report_t expected_reports [$];
  bank_req_t        expected_misses  [$];

  // STIMULUS STATE
  ctx_t               contexts [CONTEXTS];
  logic [VPN_W-1:0]   uppers   [UPPERS];
  int                 cycle;
  int                 passed;
  int                 failed;
  bit                 slot_previous;
  bit                 must_open_previous;
  bit                 fill_two_previous;
  bit                 room_previous2;
  bit                 first_slot_pending;
  int                 fence_reads;
  int                 sweep_sets      [$];    // sets the model holds at a sweep's broadcast
  int                 read_sets       [$];    // sets read since the broadcast
  int                 empty_sweeps;
  int                 exact_sweeps;
  int                 home_fences;
  int                 remote_fences;
  int                 age_kept        [MAX_AGE+1];  // by the age field
  int                 age_dropped     [MAX_AGE+1];
  bit                 prev_lookup_valid;
  bank_req_t          prev_lookup;
  bit                 prev_fill_valid;
  walk_ans_t          prev_fill;
  int                 reset_end_cycle;
  bit                 room_previous;
  int                 reset_left;
  int                 phase;
  int                 lookups;
  int                 hits;
  int                 fills;
  int                 fences;
  int                 sweeps;
  int                 sweep_lookups;
  int                 resets;
  int                 first_accesses;
  int                 old_kept        [1:5];  // by age, 5 for older
  int                 old_dropped     [1:5];
  int                 covered_by_kind [3];    // older fills dropped, by fence kind
  int                 spared_by_kind  [3];    // older fills kept past a fence, by fence kind
  int                 overflowed;
  int                 short_history;
  int                 broadcast_fills [2];    // dropped, kept
  int                 old_faults_kept;
  int                 old_superpages_kept;

  // CHECKS
  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%s cycle %0d: %s", NAME, cycle, what);
    end
  endfunction

  // MODEL FUNCTIONS
  function automatic entry_tag_t key_of(ctx_t ctx, logic [VPN_W-1:0] vpn);
    entry_tag_t key;
    key.vpn     = vpn;
    key.v       = ctx.v;
    key.vs_bare = ctx.v && (ctx.s1_mode == MODE_BARE);
    key.asid    = (ctx.s1_mode == MODE_BARE) ? '0 : ctx.asid;
    key.vmid    = ctx.v ? ctx.vmid : '0;
    return key;
  endfunction

  function automatic bit same_page(logic [VPN_W-1:0] a, logic [VPN_W-1:0] b, level_e level);
    return ((a ^ b) >> (9 * int'(level))) == '0;
  endfunction

  function automatic bit model_hit(entry_tag_t key, model_entry_t entry);
    return entry.valid && same_page(key.vpn, entry.tag.vpn, entry.xlate.level)
        && (key.v == entry.tag.v) && (key.vs_bare == entry.tag.vs_bare)
        && (key.vmid == entry.tag.vmid)
        && (entry.xlate.is_global || (key.asid == entry.tag.asid));
  endfunction

  function automatic bit model_covers(fence_t fence, entry_tag_t tag, xlate_t xlate, bit in_ways);
    level_e level;
    bit     addr_ok;
    bit     asid_ok;
    bit     vmid_ok;
    level   = tag.v ? xlate.guest_level : xlate.level;
    addr_ok = !fence.has_addr || same_page(fence.addr[12+:VPN_W], tag.vpn, level);
    asid_ok = !fence.has_asid || (!xlate.is_global && (tag.asid == fence.asid));
    vmid_ok = !fence.has_vmid || (tag.vmid == fence.vmid);
    case (fence.kind)
      FENCE_SFENCE_VMA:  return !tag.v && asid_ok && addr_ok;
      FENCE_HFENCE_VVMA:
      return (tag.v && !tag.vs_bare && vmid_ok && asid_ok && addr_ok)
          || (in_ways && fence.has_addr && (xlate.guest_level != LEVEL_4K));
      FENCE_HFENCE_GVMA: return tag.v && vmid_ok;
      default:           return 1'b1;
    endcase
  endfunction

  function automatic int set_of(logic [VPN_W-1:0] vpn);
    return int'((vpn >> BANK_W) & ((1 << SET_W) - 1));
  endfunction

  function automatic int lru_victim(bit [2:0] bits);
    if (!bits[0]) begin
      return bits[1] ? 1 : 0;
    end
    return bits[2] ? 3 : 2;
  endfunction

  function automatic void lru_touch(int set, int way);
    model_lru[set][0] = (way < 2);
    if (way < 2) begin
      model_lru[set][1] = (way == 0);
    end else begin
      model_lru[set][2] = (way == 2);
    end
  endfunction

  function automatic void model_reset();
    for (int set = 0; set < SETS; set++) begin
      model_lru[set] = '0;
      for (int way = 0; way < WAYS; way++) begin
        model_ways[set][way].valid = 1'b0;
      end
    end
    for (int entry = 0; entry < SUPERPAGES; entry++) begin
      model_sp[entry].valid = 1'b0;
    end
    model_sp_next = 0;
    model_epoch   = '0;
    model_history.delete();
    fence_out     = 1'b0;
    miss_count    = 0;
    expected_rsps.delete();
    expected_reports.delete();
    expected_misses.delete();
    prev_lookup_valid = 1'b0;
    prev_fill_valid   = 1'b0;
  endfunction

  function automatic bit model_fill_covered(fence_t fence, walk_ans_t ans);
    xlate_t fault_xlate;
    if (ans.result.fault == FAULT_NONE) begin
      return model_covers(fence, ans.tag, ans.result.xlate, 1'b0);
    end
    if (fence.has_addr && !ans.result.fault_s1_leaf
        && (fence.kind == FENCE_SFENCE_VMA || fence.kind == FENCE_HFENCE_VVMA)) begin
      return 1'b0;
    end
    fault_xlate             = ans.result.xlate;
    fault_xlate.level       = ans.result.fault_level;
    fault_xlate.guest_level = ans.result.fault_level;
    return model_covers(fence, ans.tag, fault_xlate, 1'b0);
  endfunction

  function automatic int fence_kind_index(fence_t fence);
    return (fence.kind == FENCE_SFENCE_VMA) ? 0 : (fence.kind == FENCE_HFENCE_VVMA) ? 1 : 2;
  endfunction

  // Whether the fill taken in the previous cycle is kept, with an incoming
  // broadcast of this cycle.
  function automatic bit model_fill_keep(walk_ans_t ans, bit broadcast_now, fence_t incoming);
    logic [EPOCH_W-1:0] age;
    int                 bucket;
    bit                 keep;
    age    = model_epoch - ans.epoch;
    bucket = (int'(age) > 4) ? 5 : int'(age);
    keep   = 1'b1;
    if (ans.age >= ANSWER_AGE_LIMIT) begin
      keep = 1'b0;
    end else if (age != 0) begin
      if (int'(age) > HISTORY) begin
        keep = 1'b0;
        overflowed++;
      end else if (model_history.size() < int'(age)) begin
        keep = 1'b0;
        short_history++;
      end else begin
        for (int back = 0; back < int'(age); back++) begin
          fence_t fence;
          fence = model_history[model_history.size()-1-back];
          if (model_fill_covered(fence, ans)) begin
            if (keep) begin
              covered_by_kind[fence_kind_index(fence)]++;
            end
            keep = 1'b0;
          end
        end
        if (keep) begin
          for (int back = 0; back < int'(age); back++) begin
            spared_by_kind[fence_kind_index(model_history[model_history.size()-1-back])]++;
          end
        end
      end
    end
    if (broadcast_now && (ans.age < ANSWER_AGE_LIMIT)) begin
      if (model_fill_covered(incoming, ans)) begin
        keep = 1'b0;
      end
      broadcast_fills[keep]++;
    end
    if (keep) begin
      age_kept[ans.age]++;
    end else begin
      age_dropped[ans.age]++;
    end
    if (age != 0) begin
      if (keep) begin
        old_kept[bucket]++;
        old_faults_kept += int'(ans.result.fault != FAULT_NONE);
        old_superpages_kept += int'((ans.result.fault == FAULT_NONE)
            && (ans.result.xlate.level != LEVEL_4K));
      end else begin
        old_dropped[bucket]++;
      end
    end
    return keep;
  endfunction

  // HFENCE.VVMA without ASID, VMID or address clears every V=1 way through
  // the V copies, Bare VS entries too, although it covers none of them.
  function automatic bit model_clears_v1(fence_t fence, entry_tag_t tag);
    return tag.v && (fence.kind == FENCE_HFENCE_VVMA) && !fence.has_addr && !fence.has_asid
        && !fence.has_vmid;
  endfunction

  function automatic bit fence_active();
    return fence_out && (cycle > fence_cycle);
  endfunction

  function automatic void remove_covered();
    for (int set = 0; set < SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        if (model_ways[set][way].valid && (model_covers(fence_now, model_ways[set][way].tag,
            model_ways[set][way].xlate, 1'b1) || model_clears_v1(fence_now, model_ways[set][way].tag)))
        begin
          model_ways[set][way].valid = 1'b0;
        end
      end
    end
    for (int entry = 0; entry < SUPERPAGES; entry++) begin
      if (model_sp[entry].valid && model_covers(fence_now, model_sp[entry].tag,
                                                model_sp[entry].xlate, 1'b0)) begin
        model_sp[entry].valid = 1'b0;
      end
    end
  endfunction

  function automatic void model_fill_ways(walk_ans_t ans);
    int set;
    int way;
    set = set_of(ans.tag.vpn);
    way = -1;
    for (int index = 0; index < WAYS; index++) begin
      if ((way < 0) && model_hit(ans.tag, model_ways[set][index])) begin
        way = index;
      end
    end
    for (int index = 0; index < WAYS; index++) begin
      if ((way < 0) && !model_ways[set][index].valid) begin
        way = index;
      end
    end
    if (way < 0) begin
      way = lru_victim(model_lru[set]);
    end
    model_ways[set][way].valid = 1'b1;
    model_ways[set][way].tag   = ans.tag;
    model_ways[set][way].xlate = ans.result.xlate;
    lru_touch(set, way);
  endfunction

  // The entry is chosen from the entries live in the fill's compare cycle,
  // so a broadcast in that cycle does not free entries for it.
  function automatic void model_fill_superpage(walk_ans_t ans);
    int           entry;
    model_entry_t seen;
    entry = -1;
    for (int index = 0; index < SUPERPAGES; index++) begin
      seen = model_sp[index];
      if (sp_choice_before) begin
        seen.valid = sp_valid_before[index];
      end
      if ((entry < 0) && model_hit(ans.tag, seen)
          && (seen.xlate.level == ans.result.xlate.level)) begin
        entry = index;
      end
    end
    for (int index = 0; index < SUPERPAGES; index++) begin
      if ((entry < 0) && !(sp_choice_before ? sp_valid_before[index] : model_sp[index].valid)) begin
        entry = index;
      end
    end
    if (entry < 0) begin
      entry         = model_sp_next;
      model_sp_next = (model_sp_next + 1) % SUPERPAGES;
    end
    model_sp[entry].valid = 1'b1;
    model_sp[entry].tag   = ans.tag;
    model_sp[entry].xlate = ans.result.xlate;
  endfunction

  // Stage of the lookup or fill taken in the previous cycle.
  function automatic void model_compare_stage(bit broadcast_now, fence_t incoming);
    if (prev_lookup_valid) begin
      entry_tag_t    key;
      int            set;
      int            way;
      int            entry;
      expected_rsp_t expected;
      key   = key_of(prev_lookup.miss.ctx, prev_lookup.miss.vpn);
      set   = set_of(prev_lookup.miss.vpn);
      way   = -1;
      entry = -1;
      for (int index = 0; index < WAYS; index++) begin
        if ((way < 0) && model_hit(key, model_ways[set][index])) begin
          way = index;
        end
      end
      for (int index = 0; index < SUPERPAGES; index++) begin
        if ((entry < 0) && model_hit(key, model_sp[index])) begin
          entry = index;
        end
      end
      if (fence_active()) begin
        sweep_lookups++;
      end
      if (prev_lookup.miss.refetch || ((way < 0) && (entry < 0))) begin
        expected_misses.push_back(prev_lookup);
      end else begin
        hits++;
        expected.cycle                                   = cycle + 1;
        expected.rsp                                     = '0;
        expected.rsp.waiters.valid[prev_lookup.port]     = 1'b1;
        expected.rsp.waiters.mshr[prev_lookup.port]      = prev_lookup.miss.mshr;
        expected.rsp.epoch                               = model_epoch;
        expected.rsp.result.fault                        = FAULT_NONE;
        if (way >= 0) begin
          expected.rsp.result.xlate = model_ways[set][way].xlate;
          lru_touch(set, way);
        end else begin
          expected.rsp.result.xlate = model_sp[entry].xlate;
        end
        expected_rsps.push_back(expected);
      end
    end

    if (prev_fill_valid) begin
      expected_report_t report_expected;
      bit               keep;
      keep                           = model_fill_keep(prev_fill, broadcast_now, incoming);
      report_expected.cycle          = cycle + 1;
      report_expected.report.entry   = prev_fill.entry;
      report_expected.report.dropped = !keep;
      expected_reports.push_back(report_expected);
      if (keep) begin
        expected_rsp_t expected;
        expected.cycle             = cycle + 1;
        expected.rsp.waiters       = prev_fill.waiters;
        expected.rsp.epoch         = broadcast_now ? model_epoch + 1'b1 : model_epoch;
        expected.rsp.from_walk     = 1'b1;
        expected.rsp.result        = prev_fill.result;
        expected_rsps.push_back(expected);
        if ((prev_fill.result.fault == FAULT_NONE) && (prev_fill.result.xlate.level == LEVEL_4K)
            && !broadcast_now && !(fence_active()
            && model_covers(fence_now, prev_fill.tag, prev_fill.result.xlate, 1'b1))) begin
          model_fill_ways(prev_fill);
        end
        if ((prev_fill.result.fault == FAULT_NONE) && (prev_fill.result.xlate.level != LEVEL_4K)
            && !broadcast_now && !(fence_active()
            && model_covers(fence_now, prev_fill.tag, prev_fill.result.xlate, 1'b0))) begin
          model_fill_superpage(prev_fill);
        end
      end
    end
  endfunction

  // STIMULUS
  function automatic logic [VPN_W-1:0] random_vpn();
    logic [VPN_W-1:0] upper;
    int               set;
    upper = uppers[$urandom_range(UPPERS - 1)];
    set   = ($urandom_range(3) == 0) ? $urandom_range(SETS - 1) : $urandom_range(1);
    return (upper << (BANK_W + SET_W)) | VPN_W'(set << BANK_W) | VPN_W'(HOME_BANK);
  endfunction

  function automatic ctx_t random_context();
    return contexts[$urandom_range(CONTEXTS - 1)];
  endfunction

  function automatic bank_req_t random_lookup();
    bank_req_t request;
    request               = '0;
    request.port          = PORT_W'($urandom_range(NUM_PORTS - 1));
    request.miss.mshr     = MSHR_W'($urandom());
    request.miss.prefetch = ($urandom_range(7) == 0);
    request.miss.refetch  = ($urandom_range(15) == 0);
    request.miss.vpn      = random_vpn();
    request.miss.ctx      = random_context();
    return request;
  endfunction

  // The age field follows the tracker: it counts some of the broadcasts since
  // the fill's epoch, and misses at most ALLOWANCE of them. Fills from before
  // the last sixteen broadcasts carry an age at the limit or over.
  function automatic walk_ans_t random_fill(bit broadcast_now);
    walk_ans_t ans;
    ctx_t      ctx;
    int        pick;
    int        distance;
    int        lowest;
    int        highest;
    ctx = random_context();
    ans = '0;
    // Half the fills answer a miss that the bank sent, like the tracker.
    if ((expected_misses.size() != 0) && $urandom_range(1)) begin
      ans.tag = key_of(expected_misses[0].miss.ctx, expected_misses[0].miss.vpn);
    end else begin
      ans.tag = key_of(ctx, random_vpn());
    end
    ans.entry = TRACKER_W'($urandom());
    for (int port = 0; port < NUM_PORTS; port++) begin
      ans.waiters.valid[port] = ($urandom_range(3) == 0);
      ans.waiters.mshr[port]  = MSHR_W'($urandom());
    end
    pick = $urandom_range(19);
    ans.result.xlate.level = (pick < 12) ? LEVEL_4K : (pick < 15) ? LEVEL_2M
                           : (pick < 18) ? LEVEL_1G : LEVEL_512G;
    ans.result.xlate.guest_level = ans.result.xlate.level;
    if (ans.tag.v && $urandom_range(1)) begin
      ans.result.xlate.guest_level = level_e'($urandom_range(3, int'(ans.result.xlate.level)));
    end
    ans.result.xlate.is_global = ($urandom_range(4) == 0);
    ans.result.xlate.ppn       = {$urandom(), $urandom()};
    ans.result.xlate.ppn       = ans.result.xlate.ppn & level_vpn_mask(ans.result.xlate.level);
    ans.result.xlate.s1_perm   = perm_t'($urandom());
    ans.result.xlate.g_perm    = perm_t'($urandom());
    ans.result.gpa             = {$urandom(), $urandom()};
    ans.result.implicit        = $urandom_range(1);
    ans.result.s1_perm_valid   = $urandom_range(1);
    ans.result.fault           = ($urandom_range(9) == 0) ? fault_e'($urandom_range(3, 1)) : FAULT_NONE;
    ans.result.fault_level     = (ans.result.fault == FAULT_NONE) ? LEVEL_4K : level_e'($urandom_range(3));
    ans.result.fault_g_stage   = (ans.result.fault == FAULT_GUEST_PAGE) && $urandom_range(1);
    ans.result.fault_s1_leaf   = (ans.result.fault != FAULT_NONE) && $urandom_range(1);
    // Mostly current, then one to five epochs old, then anything.
    pick = $urandom_range(15);
    distance  = (pick < 8) ? 0 : (pick < 15) ? pick % 5 + 1 : -1;
    ans.epoch = (distance >= 0) ? model_epoch - EPOCH_W'(distance) : EPOCH_W'($urandom());
    if (distance < 0) begin
      ans.age = ANSWER_AGE_W'($urandom_range(MAX_AGE, ANSWER_AGE_LIMIT));
    end else begin
      distance += int'(broadcast_now);
      lowest  = (distance > int'(ALLOWANCE)) ? distance - int'(ALLOWANCE) : 0;
      highest = (distance < int'(MAX_AGE)) ? distance : int'(MAX_AGE);
      ans.age = ANSWER_AGE_W'($urandom_range(highest, lowest));
    end
    return ans;
  endfunction

  function automatic fence_t random_fence();
    fence_t fence;
    ctx_t   ctx;
    int     pick;
    ctx   = random_context();
    fence = '0;
    pick  = $urandom_range(2);
    fence.kind     = (pick == 0) ? FENCE_SFENCE_VMA : (pick == 1) ? FENCE_HFENCE_VVMA : FENCE_HFENCE_GVMA;
    fence.has_addr = $urandom_range(1);
    fence.addr     = XLEN'(random_vpn()) << PAGE_OFFSET_W;
    if ($urandom_range(3) == 0) begin
      fence.addr[PAGE_OFFSET_W+:BANK_W] = BANK_W'($urandom());
    end
    fence.has_asid = ($urandom_range(2) == 0);
    fence.asid     = ctx.asid;
    fence.has_vmid = (fence.kind == FENCE_HFENCE_VVMA) ? ($urandom_range(7) != 0) : $urandom_range(1);
    fence.vmid     = ctx.vmid;
    return fence;
  endfunction

  function automatic bit fence_home(fence_t fence);
    return fence.addr[PAGE_OFFSET_W+:BANK_W] == BANK_W'(HOME_BANK);
  endfunction

  // Set reads of a cleanup: every set that holds an entry at the broadcast
  // for a sweep, the fenced set at its home bank only, none for a clear
  // through the flop copies.
  function automatic int fence_set_reads(fence_t fence);
    if (fence_bound(fence) == 2) begin
      return 0;
    end
    if (fence.has_addr && (fence.kind != FENCE_HFENCE_GVMA)) begin
      return 1;
    end
    return sweep_sets.size();
  endfunction

  function automatic void take_sweep_sets();
    sweep_sets.delete();
    for (int set = 0; set < SETS; set++) begin
      bit held;
      held = 1'b0;
      for (int way = 0; way < WAYS; way++) begin
        held |= model_ways[set][way].valid;
      end
      if (held) begin
        sweep_sets.push_back(set);
      end
    end
  endfunction

  function automatic int fence_bound(fence_t fence);
    bit fast;
    fast = ((fence.kind == FENCE_SFENCE_VMA) && !fence.has_addr && !fence.has_asid)
        || ((fence.kind == FENCE_HFENCE_GVMA) && !fence.has_vmid)
        || ((fence.kind == FENCE_HFENCE_VVMA) && !fence.has_addr && !fence.has_asid && !fence.has_vmid);
    if (fast || (fence.has_addr && (fence.kind != FENCE_HFENCE_GVMA) && !fence_home(fence))) begin
      return 2;
    end
    if (fence.has_addr && (fence.kind != FENCE_HFENCE_GVMA)) begin
      return 4;
    end
    // A sweep plans its first read in the cycle after the broadcast.
    return (sweep_sets.size() == 0) ? 2 : 2 * sweep_sets.size() + 3;
  endfunction

  function automatic bit fence_sweeps(fence_t fence);
    bit fast;
    fast = ((fence.kind == FENCE_SFENCE_VMA) && !fence.has_addr && !fence.has_asid)
        || ((fence.kind == FENCE_HFENCE_GVMA) && !fence.has_vmid)
        || ((fence.kind == FENCE_HFENCE_VVMA) && !fence.has_addr && !fence.has_asid && !fence.has_vmid);
    return !fast && !(fence.has_addr && (fence.kind != FENCE_HFENCE_GVMA));
  endfunction

  // OUTPUT CHECKS
  task automatic check_outputs();
    if (rsp_valid) begin
      check(expected_rsps.size() != 0 && expected_rsps[0].cycle == cycle, "answer not expected");
      if (expected_rsps.size() != 0 && expected_rsps[0].cycle == cycle) begin
        check(rsp == expected_rsps[0].rsp, $sformatf("answer %p, expected %p", rsp, expected_rsps[0].rsp));
        void'(expected_rsps.pop_front());
      end
    end else begin
      check(expected_rsps.size() == 0 || expected_rsps[0].cycle > cycle, "expected answer missing");
      if (expected_rsps.size() != 0 && expected_rsps[0].cycle <= cycle) begin
        void'(expected_rsps.pop_front());
      end
    end

    if (report_valid) begin
      check(expected_reports.size() != 0 && expected_reports[0].cycle == cycle, "fill report not expected");
      if (expected_reports.size() != 0 && expected_reports[0].cycle == cycle) begin
        check(report == expected_reports[0].report,
              $sformatf("fill report %p, expected %p", report, expected_reports[0].report));
        void'(expected_reports.pop_front());
      end
    end else begin
      check(expected_reports.size() == 0 || expected_reports[0].cycle > cycle, "fill report missing");
      if (expected_reports.size() != 0 && expected_reports[0].cycle <= cycle) begin
        void'(expected_reports.pop_front());
      end
    end

    check(miss_valid == (expected_misses.size() != 0),
          $sformatf("miss valid %0d with %0d misses expected", miss_valid, expected_misses.size()));

    if (inv_ack) begin
      check(fence_out, "acknowledge without a broadcast");
      if (fence_out) begin
        check(fence_reads == fence_set_reads(fence_now),
              $sformatf("%0d set reads for a fence that needs %0d", fence_reads,
                        fence_set_reads(fence_now)));
        if (fence_sweeps(fence_now)) begin
          check(read_sets == sweep_sets,
                $sformatf("sweep read sets %p, expected the held sets %p", read_sets, sweep_sets));
          empty_sweeps += int'(sweep_sets.size() == 0);
          if (fence_fills == 0) begin
            check(cycle - fence_cycle == fence_bound(fence_now),
                  $sformatf("sweep of %0d sets acknowledged %0d cycles after the broadcast",
                            sweep_sets.size(), cycle - fence_cycle));
            exact_sweeps++;
          end
        end
        if (fence_now.has_addr && (fence_now.kind != FENCE_HFENCE_GVMA)) begin
          if (fence_home(fence_now)) begin
            home_fences++;
          end else begin
            remote_fences++;
          end
        end
        check(cycle - fence_cycle <= fence_bound(fence_now) + 2 * fence_fills,
              $sformatf("acknowledge %0d cycles after the broadcast", cycle - fence_cycle));
        if (fence_bound(fence_now) == 2) begin
          check(cycle - fence_cycle == 2, "one-cycle clear not acknowledged two cycles later");
        end
      end
      fence_out = 1'b0;
    end else if (fence_out) begin
      check(cycle - fence_cycle <= fence_bound(fence_now) + 2 * fence_fills, "acknowledge late");
    end
  endtask

  // MAIN LOOP
  initial begin
    o_done       = 1'b0;
    rst_n        = 1'b0;
    lookup_valid = 1'b0;
    lookup       = '0;
    fill_valid   = 1'b0;
    fill         = '0;
    miss_ready   = 1'b0;
    inv_valid    = 1'b0;
    inv          = '0;
    passed       = 0;
    failed       = 0;
    cycle        = 0;
    lookups      = 0;
    hits         = 0;
    fills        = 0;
    fences       = 0;
    sweeps       = 0;
    sweep_lookups = 0;
    resets       = 0;
    first_accesses = 0;
    for (int age = 1; age <= 5; age++) begin
      old_kept[age]    = 0;
      old_dropped[age] = 0;
    end
    for (int kind = 0; kind < 3; kind++) begin
      covered_by_kind[kind] = 0;
      spared_by_kind[kind]  = 0;
    end
    overflowed          = 0;
    short_history       = 0;
    broadcast_fills     = '{0, 0};
    old_faults_kept     = 0;
    old_superpages_kept = 0;
    reset_left   = 3;
    reset_end_cycle = 0;
    room_previous = 1'b0;
    room_previous2 = 1'b0;
    slot_previous = 1'b0;
    must_open_previous = 1'b0;
    fill_two_previous = 1'b0;
    first_slot_pending = 1'b0;
    fence_reads = 0;
    empty_sweeps = 0;
    exact_sweeps = 0;
    home_fences = 0;
    remote_fences = 0;
    for (int age = 0; age <= MAX_AGE; age++) begin
      age_kept[age]    = 0;
      age_dropped[age] = 0;
    end
    fence_fills  = 0;
    fence_cycle  = 0;
    fence_now    = '0;
    phase        = 0;
    model_reset();

    for (int index = 0; index < CONTEXTS; index++) begin
      contexts[index]         = '0;
      contexts[index].v       = (index >= 2);
      contexts[index].s1_mode = (index == 5) ? MODE_BARE : MODE_SV48;
      contexts[index].asid    = ASID_W'(1 + (index % 3));
      contexts[index].s1_root = PPN_W'(index);
      contexts[index].g_mode  = MODE_SV48;
      contexts[index].vmid    = VMID_W'(1 + (index % 2));
      contexts[index].g_root  = PPN_W'(index + 8);
      contexts[index]         = ctx_normalize(contexts[index]);
    end
    for (int index = 0; index < UPPERS; index++) begin
      uppers[index] = VPN_W'($urandom_range(3)) | (VPN_W'(index) << 12) | (VPN_W'(index % 2) << 25);
    end

    while (cycle < CYCLES) begin
      bit        take_lookup;
      bit        take_fill;
      bit        broadcast;
      bit        fill_two_slots;
      bit        must_open;
      bit        room;
      fence_t    new_fence;
      walk_ans_t fill_now;
      bank_req_t lookup_now;

      @(posedge i_clk);
      #1;
      cycle++;
      // Phases take turns, so that every seed meets each of them several times.
      if (cycle % 2000 == 0) begin
        phase = (phase + 1) % 4;
      end

      // RESET
      if (reset_left == 0 && $urandom_range(1999) == 0) begin
        reset_left = $urandom_range(3, 1);
        resets++;
      end
      rst_n = (reset_left == 0);
      #1;

      if (!rst_n) begin
        // The miss valid may stay high, because the tracker's ready is low in reset
        check(!slot_open && !rsp_valid && !report_valid && !inv_ack, "outputs active in reset");
        // Inputs in reset are ignored, whatever they hold.
        lookup_valid = $urandom_range(1);
        lookup       = random_lookup();
        fill_valid   = $urandom_range(1);
        fill         = random_fill(1'b0);
        inv_valid    = $urandom_range(1);
        inv.fence    = random_fence();
        inv.epoch    = EPOCH_W'($urandom());
        miss_ready   = $urandom_range(1);
        reset_left--;
        model_reset();
        slot_previous = 1'b0;
        must_open_previous = 1'b0;
        fill_two_previous = 1'b0;
        room_previous = 1'b0;
        room_previous2 = 1'b0;
        if (reset_left == 0) begin
          reset_end_cycle = cycle + 1;
          first_slot_pending = 1'b1;
        end
        continue;
      end

      check_outputs();
      if (u_dut.inv_read) begin
        fence_reads++;
        read_sets.push_back(int'(u_dut.inv_read_set));
      end

      // INPUTS
      // Like the scheduler, drive nothing in the cycle after a fill that can
      // be cached, whatever the slot signal says.
      take_lookup = 1'b0;
      take_fill   = 1'b0;
      if (slot_previous && !fill_two_previous) begin
        int pick;
        pick = $urandom_range(99);
        case (phase)
          0: begin
            take_lookup = pick < 60;
            take_fill   = !take_lookup && pick < 80;
          end
          1: begin
            take_lookup = pick < 30;
            take_fill   = !take_lookup && pick < 75;
          end
          2: begin
            take_lookup = pick < 85;
            take_fill   = !take_lookup && pick < 95;
          end
          default: begin
            take_lookup = pick < 40;
            take_fill   = !take_lookup && pick < 55;
          end
        endcase
        // First slot the bank offers after a reset.
        if (first_slot_pending) begin
          if (!take_lookup && !take_fill) begin
            take_lookup = $urandom_range(1);
            take_fill   = !take_lookup;
          end
          first_accesses++;
          first_slot_pending = 1'b0;
        end
      end

      broadcast = !fence_out && ($urandom_range((phase == 3) ? 8 : 400) == 0);
      new_fence = random_fence();

      lookup_now    = random_lookup();
      fill_now      = random_fill(broadcast);
      lookup_valid  = take_lookup;
      lookup        = lookup_now;
      fill_valid    = take_fill;
      fill          = fill_now;
      inv_valid     = broadcast;
      inv.fence     = new_fence;
      inv.epoch     = model_epoch + 1'b1;
      miss_ready    = (phase == 1) ? ($urandom_range(9) == 0) : ($urandom_range(3) != 0);
      #1;

      fill_two_slots = take_fill && (fill_now.result.fault == FAULT_NONE);

      // SLOT RULES
      // The slot signal of the next cycle is decided in this one. It must be
      // open without a fence when the lookups that can still arrive, one in
      // the slot offered now included, leave room in the miss queue.
      if (must_open_previous) begin
        check(slot_open, "slot closed in an idle bank with room for misses");
      end
      room = miss_count + int'(prev_lookup_valid) + int'(take_lookup) + int'(slot_open) + 1
          <= MISS_DEPTH;
      must_open = !fence_out && !broadcast && room;
      if (fence_out && fence_sweeps(fence_now) && !fill_two_previous && room_previous
          && room_previous2) begin
        check(slot_open || slot_previous, "sweep closed two slots running");
      end
      if (fence_out && take_fill) begin
        fence_fills++;
      end

      // MISS QUEUE
      if (miss_valid && miss_ready) begin
        if (expected_misses.size() != 0) begin
          check(miss == expected_misses[0],
                $sformatf("miss %p, expected %p", miss, expected_misses[0]));
          void'(expected_misses.pop_front());
          miss_count--;
        end
      end

      // MODEL
      sp_choice_before = fence_out && (cycle == fence_cycle + 1);
      for (int entry = 0; entry < SUPERPAGES; entry++) begin
        sp_valid_before[entry] = model_sp[entry].valid;
      end
      if (fence_out && (cycle == fence_cycle + 1)) begin
        remove_covered();
      end
      begin
        int pushed;
        pushed = expected_misses.size();
        model_compare_stage(broadcast, new_fence);
        miss_count += expected_misses.size() - pushed;
      end
      if (broadcast) begin
        fence_out   = 1'b1;
        fence_reads = 0;
        fence_cycle = cycle;
        fence_now   = new_fence;
        fence_fills = int'(take_fill);
        read_sets.delete();
        take_sweep_sets();
        model_epoch = inv.epoch;
        model_history.push_back(new_fence);
        if (model_history.size() > 16) begin
          void'(model_history.pop_front());
        end
        fences++;
        if (fence_sweeps(new_fence)) begin
          sweeps++;
        end
      end

      prev_lookup_valid   = take_lookup;
      prev_lookup         = lookup_now;
      prev_fill_valid     = take_fill;
      prev_fill           = fill_now;
      lookups            += int'(take_lookup);
      fills              += int'(take_fill);
      slot_previous       = slot_open;
      must_open_previous  = must_open;
      room_previous2      = room_previous;
      room_previous       = room;
      fill_two_previous   = fill_two_slots;
    end

    lookup_valid = 1'b0;
    fill_valid   = 1'b0;
    inv_valid    = 1'b0;
    check(lookups > CYCLES / 10 && hits > CYCLES / 50 && fills > CYCLES / 20 && sweeps > 2
          && resets > 2 && first_accesses > 2, "stimulus too thin");

    // Older fills: every age kept and dropped, each fence kind covering and
    // sparing, the history outrun, and fills checked against a broadcast
    for (int age = 1; age <= HISTORY; age++) begin
      check(old_kept[age] > 0 && old_dropped[age] > 0,
            $sformatf("no fill %0d epochs old both kept and dropped", age));
    end
    for (int kind = 0; kind < 3; kind++) begin
      check(covered_by_kind[kind] > 0 && spared_by_kind[kind] > 0,
            $sformatf("fence kind %0d never both covered and spared an older fill", kind));
    end
    check(overflowed == 0 && short_history > 0 && old_kept[5] == 0,
          "a fill older than the history reached the check under the age limit, or was kept");
    // Age field: every age under the limit kept, the limit itself dropped
    for (int age = 0; age < ANSWER_AGE_LIMIT; age++) begin
      check(age_kept[age] > 0, $sformatf("no fill of age %0d kept", age));
    end
    check(age_dropped[ANSWER_AGE_LIMIT] > 0 && age_kept[ANSWER_AGE_LIMIT] == 0,
          "no fill at the age limit dropped, or one kept");
    check(home_fences > 0 && remote_fences > 0, "address fences not seen at home and elsewhere");
    check(empty_sweeps > 0 && exact_sweeps > 0, "no sweep of an empty bank, or none without a fill");
    check(broadcast_fills[0] > 0 && broadcast_fills[1] > 0,
          "no fill both kept and dropped against a broadcast in its check cycle");
    check(old_faults_kept > 0 && old_superpages_kept > 0, "no older fault or superpage fill kept");

    $display("%s: %0d lookups, %0d hits, %0d fills, %0d fences, %0d sweeps, %0d lookups during cleanup, %0d resets",
             NAME, lookups, hits, fills, fences, sweeps, sweep_lookups, resets);
    $display("%s: older fills kept %p, dropped %p by age; covered %p, spared %p by kind; %0d past the history, %0d before it filled; against a broadcast %0d dropped, %0d kept",
             NAME, old_kept, old_dropped, covered_by_kind, spared_by_kind, overflowed, short_history,
             broadcast_fills[0], broadcast_fills[1]);
    $display("%s: by age field kept %p, dropped %p; %0d address fences at home, %0d elsewhere",
             NAME, age_kept, age_dropped, home_fences, remote_fences);
    $display("%s: %0d sweeps of an empty bank, %0d acknowledged without a fill during them",
             NAME, empty_sweeps, exact_sweeps);
    o_passed = passed;
    o_failed = failed;
    o_done   = 1'b1;
  end

endmodule
