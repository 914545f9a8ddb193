// Unit testbench of the L1 TLB against a translation model written from the interface specification.
module tb_l1_tlb
  import hs_pkg::*;
#(
  parameter int unsigned ENTRIES = L1D_ENTRIES
);

  localparam int unsigned MSHRS     = L1_MSHRS;
  localparam int unsigned CREDITS   = PORT_QUEUE_DEPTH;
  localparam int unsigned NUM_TAGS  = 1 << TAG_W;
  localparam longint      MAX_CYCLES = 400000;
  localparam longint      MAX_AGE    = 4000;
  localparam longint      NEVER      = 64'h7fff_ffff_ffff_ffff;

  // CLOCK AND DUT
  logic        clk;
  logic        rst_n;
  logic        lookup_valid;
  logic        lookup_ready;
  lookup_req_t lookup;
  logic        answer_valid;
  lookup_rsp_t answer;
  logic        miss_valid;
  miss_req_t   miss;
  logic        miss_credit;
  logic        fill_valid;
  l1_fill_t    fill;
  logic        inv_valid;
  inv_t        inv;
  logic        inv_ack;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  hs_l1_tlb #(
    .ENTRIES(ENTRIES),
    .MSHRS  (MSHRS),
    .CREDITS(CREDITS)
  ) dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_lookup_valid(lookup_valid),
    .o_lookup_ready(lookup_ready),
    .i_lookup      (lookup),
    .o_answer_valid(answer_valid),
    .o_answer      (answer),
    .o_miss_valid  (miss_valid),
    .o_miss        (miss),
    .i_miss_credit (miss_credit),
    .i_fill_valid  (fill_valid),
    .i_fill        (fill),
    .i_inv_valid   (inv_valid),
    .i_inv         (inv),
    .o_inv_ack     (inv_ack)
  );

  // CHECK COUNTERS
  int unsigned passed;
  int unsigned failed;
  longint      cycle;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    return (limit == 0) ? 0 : ($urandom % limit);
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // TRANSLATION MODEL
  typedef struct packed {
    fault_e           fault;
    level_e           fault_level;  // level of the PTE where the walk stopped
    logic             fault_s1_leaf;  // a first-stage PTE decides the fault
    logic             implicit;
    logic             s1_perm_valid;
    logic [GPA_W-1:0] pte_gpa;
    logic [PPN_W-1:0] ppn_base;
    logic [PPN_W-1:0] gpa_page_base;
    perm_t            s1_perm;
    perm_t            g_perm;
  } content_t;

  typedef struct packed {
    longint   made;     // cycle from which fills carry it
    longint   retired;  // acknowledge cycle of the fence that replaced it
    content_t content;
  } version_t;

  class region_c;
    logic              v;
    logic [VMID_W-1:0] vmid;
    logic              vs_bare;
    logic              is_global;
    logic [ASID_W-1:0] asid;
    level_e            level;
    level_e            guest_level;
    logic [VPN_W-1:0]  vpn_base;
    mode_e             s1_mode;
    mode_e             g_mode;
    version_t          versions[$];
  endclass

  localparam int NUM_CTX = 11;
  ctx_t    contexts[NUM_CTX];
  region_c regions[$];
  int      context_regions[NUM_CTX][$];
  int      force_fault_level;  // stopping level of an unmapped page's fault, -1 random
  int      force_fault_s1_leaf;  // the same for its first-stage owner bit, -1 by the mode
  int      force_fault_global;   // the same for its global bit, -1 clear

  function automatic logic [VPN_W-1:0] size_mask(level_e level);
    logic [VPN_W-1:0] mask;
    mask = '1;
    for (int step = 0; step < int'(level); step++) begin
      mask = mask << LEVEL_VPN_W;
    end
    return mask;
  endfunction

  // Frame bits at and above a page's size. The VPN mask is inverted at its own
  // width before it is widened, because a cast widens its operand first and
  // would set bits 43:38 of the inverse.
  function automatic logic [PPN_W-1:0] frame_mask(level_e level);
    logic [VPN_W-1:0] below;
    below = ~size_mask(level);
    return ~PPN_W'(below);
  endfunction

  function automatic logic [VPN_W-1:0] vpn_of(logic [XLEN-1:0] vaddr);
    return vaddr[PAGE_OFFSET_W+VPN_W-1:PAGE_OFFSET_W];
  endfunction

  function automatic ctx_t make_ctx(logic v, mode_e s1_mode, logic [ASID_W-1:0] asid, mode_e g_mode,
                                    logic [VMID_W-1:0] vmid);
    ctx_t ctx;
    ctx.v       = v;
    ctx.s1_mode = s1_mode;
    ctx.asid    = asid;
    ctx.s1_root = {$urandom, $urandom};
    ctx.g_mode  = g_mode;
    ctx.vmid    = vmid;
    ctx.g_root  = (g_mode == MODE_BARE) ? '0 : {$urandom, $urandom};
    return ctx;
  endfunction

  function automatic void build_contexts();
    contexts[0]  = make_ctx(1'b0, MODE_BARE, 16'h0000, MODE_BARE, 14'd0);
    contexts[1]  = make_ctx(1'b0, MODE_SV39, 16'h0011, MODE_BARE, 14'd0);
    contexts[2]  = make_ctx(1'b0, MODE_SV48, 16'h0022, MODE_BARE, 14'd0);
    contexts[3]  = make_ctx(1'b0, MODE_SV48, 16'h0033, MODE_BARE, 14'd0);
    contexts[4]  = make_ctx(1'b1, MODE_SV39, 16'h0011, MODE_SV39, 14'd5);
    contexts[5]  = make_ctx(1'b1, MODE_SV48, 16'h0044, MODE_SV39, 14'd5);
    contexts[6]  = make_ctx(1'b1, MODE_SV48, 16'h0011, MODE_SV48, 14'd6);
    contexts[7]  = make_ctx(1'b1, MODE_BARE, 16'h0000, MODE_SV48, 14'd6);
    contexts[8]  = make_ctx(1'b1, MODE_BARE, 16'h0000, MODE_SV39, 14'd5);
    contexts[9]  = make_ctx(1'b1, MODE_BARE, 16'h0000, MODE_BARE, 14'd9);
    contexts[10] = make_ctx(1'b1, MODE_SV39, 16'h0055, MODE_BARE, 14'd9);
  endfunction

  function automatic bit is_passthrough(ctx_t ctx);
    return (ctx.s1_mode == MODE_BARE) && (!ctx.v || (ctx.g_mode == MODE_BARE));
  endfunction

  // Largest page a mode can map.
  function automatic level_e top_level(mode_e mode);
    return (mode == MODE_SV48) ? LEVEL_512G : LEVEL_1G;
  endfunction

  function automatic level_e random_level(level_e highest);
    int unsigned pick;
    pick = $urandom % 100;
    if (pick < 45 || highest == LEVEL_4K) return LEVEL_4K;
    if (pick < 75 || highest == LEVEL_2M) return LEVEL_2M;
    if (pick < 92 || highest == LEVEL_1G) return LEVEL_1G;
    return LEVEL_512G;
  endfunction

  function automatic level_e random_level_between(level_e lowest, level_e highest);
    if (highest <= lowest) return lowest;
    return level_e'(int'(lowest) + random_below(int'(highest) - int'(lowest) + 1));
  endfunction

  // A random page number that a context can reach, aligned to the given size.
  function automatic logic [VPN_W-1:0] random_vpn(ctx_t ctx, level_e level);
    logic [VPN_W-1:0] vpn;
    vpn = {$urandom, $urandom};
    // keep pages near each other so that superpages and small pages mix
    if (chance(70)) begin
      vpn[25:20] = '0;
    end
    if (ctx.s1_mode == MODE_SV39) begin
      vpn = {{(VPN_W - 27) {vpn[26]}}, vpn[26:0]};
    end else if (ctx.s1_mode == MODE_SV48) begin
      vpn = {{(VPN_W - 36) {vpn[35]}}, vpn[35:0]};
    end else if (ctx.g_mode == MODE_SV39) begin
      vpn = {{(VPN_W - 29) {1'b0}}, vpn[28:0]};
    end
    return vpn & size_mask(level);
  endfunction

  function automatic content_t random_content(region_c region);
    content_t content;
    int unsigned pick;
    content = '0;
    content.ppn_base      = {$urandom, $urandom};
    content.ppn_base      = content.ppn_base & frame_mask(region.level);
    content.gpa_page_base = {$urandom, $urandom};
    content.gpa_page_base = content.gpa_page_base & frame_mask(region.guest_level);
    if (region.g_mode == MODE_SV39) begin
      content.gpa_page_base[PPN_W-1:29] = '0;
    end else begin
      content.gpa_page_base[PPN_W-1:38] = '0;
    end
    content.pte_gpa = {$urandom, $urandom};
    pick = $urandom % 6;
    unique case (pick)
      0: content.s1_perm = '{r: 1'b1, w: 1'b0, x: 1'b0, u: 1'b0};
      1: content.s1_perm = '{r: 1'b1, w: 1'b1, x: 1'b0, u: 1'b0};
      2: content.s1_perm = '{r: 1'b0, w: 1'b0, x: 1'b1, u: 1'b0};
      3: content.s1_perm = '{r: 1'b1, w: 1'b0, x: 1'b1, u: 1'b0};
      default: content.s1_perm = '{r: 1'b1, w: 1'b1, x: 1'b1, u: 1'b0};
    endcase
    content.s1_perm.u = chance(50);
    pick = $urandom % 6;
    unique case (pick)
      0: content.g_perm = '{r: 1'b1, w: 1'b0, x: 1'b0, u: 1'b1};
      1: content.g_perm = '{r: 1'b1, w: 1'b1, x: 1'b0, u: 1'b1};
      2: content.g_perm = '{r: 1'b0, w: 1'b0, x: 1'b1, u: 1'b1};
      3: content.g_perm = '{r: 1'b1, w: 1'b0, x: 1'b1, u: 1'b1};
      default: content.g_perm = '{r: 1'b1, w: 1'b1, x: 1'b1, u: 1'b1};
    endcase
    content.g_perm.u = !chance(4);

    content.fault = FAULT_NONE;
    if (chance(12)) begin
      if (!region.v) begin
        content.fault         = chance(70) ? FAULT_PAGE : FAULT_ACCESS;
        content.s1_perm_valid = (content.fault == FAULT_ACCESS) && chance(50);
      end else if (region.vs_bare) begin
        content.fault = chance(70) ? FAULT_GUEST_PAGE : FAULT_ACCESS;
      end else begin
        pick = $urandom % 3;
        content.fault = (pick == 0) ? FAULT_PAGE : (pick == 1) ? FAULT_GUEST_PAGE : FAULT_ACCESS;
        content.implicit = (content.fault == FAULT_GUEST_PAGE) && chance(50);
        content.s1_perm_valid = (content.fault != FAULT_PAGE) && !content.implicit && chance(60);
      end
      // The stopping PTE maps no less than the region, because a fence
      // anywhere in the region changes all of it.
      content.fault_level = random_level_between(region.guest_level,
                                                 top_level(region.vs_bare ? region.g_mode : region.s1_mode));
      // a first-stage PTE decides every first-stage fault and a fault of the
      // final address, but no G-stage fault of a table read or Bare VS stage
      if (region.vs_bare || content.implicit) begin
        content.fault_s1_leaf = 1'b0;
      end else if (!region.v || content.fault == FAULT_PAGE || content.s1_perm_valid) begin
        content.fault_s1_leaf = 1'b1;
      end else begin
        content.fault_s1_leaf = chance(50);
      end
    end
    return content;
  endfunction

  function automatic bit regions_overlap(region_c first, region_c second);
    level_e larger;
    if (first.v != second.v) return 0;
    if (first.v && (first.vmid != second.vmid || first.vs_bare != second.vs_bare)) return 0;
    if (!first.is_global && !second.is_global && !first.vs_bare && first.asid != second.asid) return 0;
    larger = (first.guest_level > second.guest_level) ? first.guest_level : second.guest_level;
    return ((first.vpn_base ^ second.vpn_base) & size_mask(larger)) == '0;
  endfunction

  function automatic void add_region(int owner, bit copy_other);
    region_c region;
    region_c other;
    level_e  g_level;
    ctx_t    ctx;
    bit      clash;
    ctx = contexts[owner];
    for (int attempt = 0; attempt < 50; attempt++) begin
      region             = new();
      region.v           = ctx.v;
      region.vmid        = ctx.v ? ctx.vmid : '0;
      region.vs_bare     = ctx.v && (ctx.s1_mode == MODE_BARE);
      region.asid        = (ctx.s1_mode == MODE_BARE) ? '0 : ctx.asid;
      region.is_global   = !region.vs_bare && chance(15);
      region.s1_mode     = ctx.s1_mode;
      region.g_mode      = ctx.v ? ctx.g_mode : MODE_BARE;
      if (region.vs_bare) begin
        region.level       = random_level(top_level(ctx.g_mode));
        region.guest_level = region.level;
      end else begin
        region.guest_level = random_level(top_level(ctx.s1_mode));
        region.level       = region.guest_level;
        if (ctx.v && ctx.g_mode != MODE_BARE) begin
          g_level = random_level(top_level(ctx.g_mode));
          if (g_level < region.level) region.level = g_level;
        end
      end
      region.vpn_base = random_vpn(ctx, region.guest_level);

      // same pages under another address space, to test the ASID compare
      if (copy_other && !region.is_global) begin
        foreach (regions[index]) begin
          other = regions[index];
          if (other.v == region.v && other.vmid == region.vmid && other.vs_bare == region.vs_bare &&
              !other.is_global && other.asid != region.asid && other.s1_mode == region.s1_mode &&
              other.g_mode == region.g_mode) begin
            region.vpn_base    = other.vpn_base;
            region.level       = other.level;
            region.guest_level = other.guest_level;
            break;
          end
        end
      end

      clash = 0;
      foreach (regions[index]) begin
        if (regions_overlap(regions[index], region)) clash = 1;
      end
      if (!clash) begin
        region.versions.push_back('{made: 0, retired: NEVER, content: random_content(region)});
        regions.push_back(region);
        return;
      end
    end
  endfunction

  // Whether a context reaches a region, and so may look it up.
  function automatic bit reaches(ctx_t ctx, region_c region);
    if (is_passthrough(ctx)) return 0;
    if (region.v != ctx.v) return 0;
    if (ctx.v && (region.vmid != ctx.vmid)) return 0;
    if (region.vs_bare != (ctx.v && ctx.s1_mode == MODE_BARE)) return 0;
    if (!region.vs_bare && !region.is_global && region.asid != ctx.asid) return 0;
    if (region.s1_mode != ctx.s1_mode || region.g_mode != (ctx.v ? ctx.g_mode : MODE_BARE)) return 0;
    return 1;
  endfunction

  function automatic void build_regions();
    for (int round = 0; round < 6; round++) begin
      for (int owner = 0; owner < NUM_CTX; owner++) begin
        if (!is_passthrough(contexts[owner])) add_region(owner, round >= 3 && chance(40));
      end
    end
    for (int owner = 0; owner < NUM_CTX; owner++) begin
      foreach (regions[index]) begin
        if (reaches(contexts[owner], regions[index])) context_regions[owner].push_back(index);
      end
    end
  endfunction

  // Region that translates a page in a context, or -1 where nothing is mapped.
  function automatic int find_region(ctx_t ctx, logic [VPN_W-1:0] vpn);
    region_c region;
    logic    vs_bare;
    vs_bare = ctx.v && (ctx.s1_mode == MODE_BARE);
    foreach (regions[index]) begin
      region = regions[index];
      if (region.v == ctx.v && (!ctx.v || region.vmid == ctx.vmid) && region.vs_bare == vs_bare &&
          (region.is_global || vs_bare || region.asid == ctx.asid) &&
          (((region.vpn_base ^ vpn) & size_mask(region.guest_level)) == '0)) begin
        return index;
      end
    end
    return -1;
  endfunction

  // PERMISSION MODEL
  function automatic bit first_stage_allows(lookup_req_t request, perm_t perm);
    if (!request.priv_s && !perm.u) return 0;
    if (request.priv_s && perm.u && (request.access == ACCESS_FETCH || !request.sum)) return 0;
    unique case (request.access)
      ACCESS_FETCH: return perm.x;
      ACCESS_STORE, ACCESS_AMO: return perm.w;
      default: begin
        if (request.hlvx) return perm.x;
        return perm.r || (perm.x && (request.mxr || (request.ctx.v && request.vs_mxr)));
      end
    endcase
  endfunction

  function automatic bit g_stage_allows(lookup_req_t request, perm_t perm);
    if (!perm.u) return 0;
    unique case (request.access)
      ACCESS_FETCH: return perm.x;
      ACCESS_STORE, ACCESS_AMO: return perm.w;
      default: begin
        if (request.hlvx) return perm.x;
        return perm.r || (perm.x && request.mxr);
      end
    endcase
  endfunction

  // Answer of a lookup that the L1 settles without a walk, if any.
  function automatic bit local_answer(lookup_req_t request, output lookup_rsp_t expected);
    logic [XLEN-1:0] vaddr;
    vaddr    = request.vaddr;
    expected = '0;
    expected.tag = request.tag;
    if (is_passthrough(request.ctx)) begin
      if (vaddr[63:56] != '0) expected.fault = FAULT_ACCESS;
      else expected.ppn = vaddr[55:12];
      return 1;
    end
    if (request.ctx.s1_mode == MODE_SV39 && vaddr[63:39] != {25{vaddr[38]}}) begin
      expected.fault = FAULT_PAGE;
      return 1;
    end
    if (request.ctx.s1_mode == MODE_SV48 && vaddr[63:48] != {16{vaddr[47]}}) begin
      expected.fault = FAULT_PAGE;
      return 1;
    end
    if (request.ctx.v && request.ctx.s1_mode == MODE_BARE) begin
      if ((request.ctx.g_mode == MODE_SV39 && vaddr[63:41] != '0) ||
          (request.ctx.g_mode == MODE_SV48 && vaddr[63:50] != '0)) begin
        expected.fault = FAULT_GUEST_PAGE;
        expected.gpa   = vaddr[55:0];
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic logic [PPN_W-1:0] page_offset_in(region_c region, logic [VPN_W-1:0] vpn);
    return PPN_W'(vpn - region.vpn_base);
  endfunction

  // Answer of a lookup under one version of its region (or of an unmapped page).
  function automatic lookup_rsp_t model_answer(lookup_req_t request, int index, int version);
    lookup_rsp_t      expected;
    region_c          region;
    content_t         content;
    logic [VPN_W-1:0] vpn;
    logic [PPN_W-1:0] gpa_page;
    bit               s1_paged;
    bit               g_paged;
    vpn      = vpn_of(request.vaddr);
    expected = '0;
    expected.tag = request.tag;
    s1_paged = request.ctx.s1_mode != MODE_BARE;
    g_paged  = request.ctx.v && request.ctx.g_mode != MODE_BARE;
    if (index < 0) begin
      if (!s1_paged) begin
        expected.fault = FAULT_GUEST_PAGE;
        expected.gpa   = request.vaddr[55:0];
      end else begin
        expected.fault = FAULT_PAGE;
      end
      return expected;
    end
    region   = regions[index];
    content  = region.versions[version].content;
    gpa_page = content.gpa_page_base + page_offset_in(region, vpn);
    if (content.fault != FAULT_NONE) begin
      if (content.s1_perm_valid && s1_paged && !first_stage_allows(request, content.s1_perm)) begin
        expected.fault = FAULT_PAGE;
      end else begin
        expected.fault = content.fault;
        if (content.fault == FAULT_GUEST_PAGE) begin
          expected.implicit = content.implicit;
          expected.gpa      = content.implicit ? content.pte_gpa : {gpa_page, request.vaddr[11:0]};
        end
      end
    end else if (s1_paged && !first_stage_allows(request, content.s1_perm)) begin
      expected.fault = FAULT_PAGE;
    end else if (g_paged && !g_stage_allows(request, content.g_perm)) begin
      expected.fault = FAULT_GUEST_PAGE;
      expected.gpa   = {gpa_page, request.vaddr[11:0]};
    end else begin
      expected.ppn = content.ppn_base + page_offset_in(region, vpn);
    end
    return expected;
  endfunction

  // Walk answer for a miss, as the L2 and walkers would give it.
  function automatic walk_result_t walk_answer(ctx_t ctx, logic [VPN_W-1:0] vpn, int index, int version,
                                               bit from_walk);
    walk_result_t     result;
    region_c          region;
    content_t         content;
    logic [PPN_W-1:0] gpa_page;
    result = {$urandom, $urandom, $urandom, $urandom};
    if (index < 0) begin
      result.fault         = (ctx.s1_mode == MODE_BARE) ? FAULT_GUEST_PAGE : FAULT_PAGE;
      result.fault_g_stage = ctx.s1_mode == MODE_BARE;
      result.fault_s1_leaf = (force_fault_s1_leaf >= 0) ? 1'(force_fault_s1_leaf) :
                             ctx.s1_mode != MODE_BARE;
      result.xlate.is_global = (force_fault_global >= 0) ? 1'(force_fault_global) : 1'b0;
      result.fault_level   = (force_fault_level >= 0) ? level_e'(force_fault_level) :
                             random_level_between(LEVEL_4K, top_level((ctx.s1_mode == MODE_BARE) ?
                                                                      ctx.g_mode : ctx.s1_mode));
      result.implicit      = 1'b0;
      result.s1_perm_valid = 1'b0;
      result.gpa           = {vpn, 12'h000};
      return result;
    end
    region   = regions[index];
    content  = region.versions[version].content;
    gpa_page = content.gpa_page_base + page_offset_in(region, vpn);
    result.fault         = content.fault;
    result.implicit      = content.implicit;
    result.s1_perm_valid = content.s1_perm_valid;
    if (content.fault != FAULT_NONE) begin
      result.fault_level   = content.fault_level;
      result.fault_g_stage = content.fault == FAULT_GUEST_PAGE;
      result.fault_s1_leaf = content.fault_s1_leaf;
      result.xlate.is_global = region.is_global;
      result.gpa = content.implicit ? content.pte_gpa : {gpa_page, 12'h000};
      result.xlate.s1_perm = content.s1_perm;
      return result;
    end
    result.s1_perm_valid     = 1'b0;
    result.implicit          = 1'b0;
    result.xlate.level       = region.level;
    result.xlate.guest_level = region.guest_level;
    result.xlate.is_global   = region.is_global;
    result.xlate.ppn         = (content.ppn_base + page_offset_in(region, vpn)) &
                               frame_mask(region.level);
    result.xlate.s1_perm     = content.s1_perm;
    result.xlate.g_perm      = content.g_perm;
    if (from_walk) begin
      result.gpa = {gpa_page, 12'h000};
    end
    return result;
  endfunction

  // LOOKUP GENERATION
  function automatic logic [XLEN-1:0] vaddr_of(ctx_t ctx, logic [VPN_W-1:0] vpn, logic [11:0] offset);
    logic [XLEN-1:0] vaddr;
    vaddr = {{(XLEN - VPN_W - PAGE_OFFSET_W) {1'b0}}, vpn, offset};
    if (ctx.s1_mode == MODE_SV39) vaddr = {{25{vaddr[38]}}, vaddr[38:0]};
    if (ctx.s1_mode == MODE_SV48) vaddr = {{16{vaddr[47]}}, vaddr[47:0]};
    return vaddr;
  endfunction

  function automatic lookup_req_t random_lookup(int context_index, int region_hint);
    lookup_req_t      request;
    ctx_t             ctx;
    region_c          region;
    logic [VPN_W-1:0] vpn;
    int unsigned      pieces;
    int unsigned      pick;
    ctx = contexts[context_index];
    // fields that the modes leave unused carry noise
    if (ctx.s1_mode == MODE_BARE) begin
      ctx.asid    = $urandom;
      ctx.s1_root = {$urandom, $urandom};
    end
    if (!ctx.v) begin
      ctx.g_mode = mode_e'($urandom % 3);
      ctx.vmid   = $urandom;
      ctx.g_root = {$urandom, $urandom};
    end
    request        = '0;
    request.ctx    = ctx;
    request.access = access_e'($urandom % 4);
    request.priv_s = chance(60);
    request.sum    = chance(50);
    request.mxr    = chance(30);
    request.vs_mxr = chance(30);
    request.hlvx   = (request.access == ACCESS_LOAD) && ctx.v && chance(15);
    request.prefetch = chance(10);

    if (is_passthrough(ctx)) begin
      request.vaddr = {$urandom, $urandom};
      if (chance(80)) request.vaddr[63:56] = '0;
      return request;
    end

    pick = $urandom % 100;
    if ((pick < 85 || region_hint >= 0) && context_regions[context_index].size() != 0) begin
      if (region_hint < 0) begin
        region_hint = context_regions[context_index][random_below(context_regions[context_index].size())];
      end
      region = regions[region_hint];
      pieces = 1 << (LEVEL_VPN_W * (int'(region.guest_level) - int'(region.level)));
      if (pieces > 3) pieces = 3;
      vpn = region.vpn_base;
      vpn = vpn + (VPN_W'(random_below(pieces)) << (LEVEL_VPN_W * int'(region.level)));
      vpn = vpn | (VPN_W'({$urandom, $urandom}) & ~size_mask(region.level) & VPN_W'(chance(50) ? 3 : '1));
    end else begin
      vpn = random_vpn(ctx, LEVEL_4K);
    end
    request.vaddr = vaddr_of(ctx, vpn, 12'($urandom));

    if (chance(3)) begin
      // address outside the mode's range
      if (ctx.s1_mode == MODE_SV39) request.vaddr[39 + random_below(25)] ^= 1'b1;
      else if (ctx.s1_mode == MODE_SV48) request.vaddr[48 + random_below(16)] ^= 1'b1;
      else if (ctx.g_mode == MODE_SV39) request.vaddr[41 + random_below(23)] = 1'b1;
      else request.vaddr[50 + random_below(14)] = 1'b1;
    end
    return request;
  endfunction

  // L1 CONTENT MODEL
  // Every translation that the L1 may hold, from the fills it must keep. A
  // broadcast that covers an entry removes it at the acknowledge, so from the
  // acknowledge cycle on no answer may come from it. The coverage rules are the
  // least the specification asks for, so the model holds at least what the L1 does.
  typedef struct {
    int               version;
    logic [VPN_W-1:0] vpn;          // base at the entry's size
    level_e           level;
    level_e           guest_level;
    entry_tag_t       tag;          // context of the miss, VPN zero
    logic             is_global;
    logic             fault;
    level_e           fault_level;  // size of the region that a fault stands for
    logic             fault_s1_leaf;  // address fences reach the fault
    bit               covered;      // by a broadcast not yet acknowledged
  } held_t;

  held_t              held[int][$];  // by region, -1 for unmapped pages
  inv_t               heard[$];      // the L1's broadcast history, newest last
  logic [EPOCH_W-1:0] held_epoch;
  miss_req_t          fill_miss;     // the miss that the driven fill answers
  int                 fill_region;
  int                 fill_version;
  int unsigned        held_fills;
  int unsigned        held_drops;
  int unsigned        held_removed;
  int unsigned        held_hits;

  // HFENCE.VVMA orders the VS stage only, so it covers no entry or fault of a
  // Bare VS stage, which goes with HFENCE.GVMA of its VMID.
  function automatic bit held_covered(fence_t fence, held_t entry);
    if (fence.kind == FENCE_SFENCE_VMA) begin
      if (entry.tag.v) return 0;
    end else begin
      if (!entry.tag.v) return 0;
      if (fence.kind == FENCE_HFENCE_GVMA) return !fence.has_vmid || fence.vmid == entry.tag.vmid;
      if (!fence.has_vmid || fence.vmid != entry.tag.vmid || entry.tag.vs_bare) return 0;
    end
    if (fence.has_asid && (entry.is_global || fence.asid != entry.tag.asid)) return 0;
    // an address fence covers a translation by its guest leaf, a fault by the
    // region of its stopping PTE when a first-stage PTE decides it
    if (fence.has_addr && entry.fault && !entry.fault_s1_leaf) return 0;
    if (fence.has_addr &&
        ((vpn_of(fence.addr) ^ entry.vpn) & size_mask(entry.fault ? entry.fault_level : entry.guest_level))
        != '0) begin
      return 0;
    end
    return 1;
  endfunction

  // Kept when the fill's epoch is the L1's, or the history holds every
  // broadcast since and none covers the fill.
  function automatic bit held_keeps(held_t entry, logic [EPOCH_W-1:0] fill_epoch);
    int unsigned behind;
    behind = int'(EPOCH_W'(held_epoch - fill_epoch));
    if (behind == 0) return 1;
    if (behind > L1_HISTORY || behind > heard.size()) return 0;
    for (int back = 1; back <= int'(behind); back++) begin
      if (held_covered(heard[heard.size()-back].fence, entry)) return 0;
    end
    return 1;
  endfunction

  function automatic void held_fill(l1_fill_t arrived);
    held_t entry;
    int    region;
    region            = fill_region;
    entry.version     = fill_version;
    entry.fault       = arrived.result.fault != FAULT_NONE;
    entry.level       = entry.fault ? LEVEL_4K : arrived.result.xlate.level;
    entry.guest_level = entry.fault ? LEVEL_4K : arrived.result.xlate.guest_level;
    entry.is_global   = arrived.result.xlate.is_global;
    entry.fault_level = arrived.result.fault_level;
    entry.fault_s1_leaf = entry.fault && arrived.result.fault_s1_leaf;
    entry.vpn         = fill_miss.vpn & size_mask(entry.level);
    entry.tag         = ctx_tag(fill_miss.ctx, '0);
    entry.covered     = 0;
    if (!held_keeps(entry, arrived.epoch)) begin
      held_drops++;
      return;
    end
    held_fills++;
    if (held.exists(region)) begin
      for (int index = 0; index < held[region].size(); index++) begin
        if (!held[region][index].covered && held[region][index].version == entry.version &&
            held[region][index].vpn == entry.vpn && held[region][index].level == entry.level &&
            held[region][index].tag == entry.tag && held[region][index].fault_level == entry.fault_level &&
            held[region][index].fault_s1_leaf == entry.fault_s1_leaf &&
            held[region][index].is_global == entry.is_global) begin
          return;
        end
      end
    end
    held[region].push_back(entry);
  endfunction

  function automatic void held_broadcast(inv_t broadcast);
    foreach (held[region]) begin
      for (int index = 0; index < held[region].size(); index++) begin
        if (held_covered(broadcast.fence, held[region][index])) held[region][index].covered = 1;
      end
    end
    heard.push_back(broadcast);
    if (heard.size() > L1_HISTORY) void'(heard.pop_front());
    held_epoch = broadcast.epoch;
  endfunction

  function automatic void held_acknowledge();
    foreach (held[region]) begin
      for (int index = held[region].size() - 1; index >= 0; index--) begin
        if (held[region][index].covered) begin
          held[region].delete(index);
          held_removed++;
        end
      end
    end
  endfunction

  function automatic void held_reset();
    held.delete();
    heard.delete();
    held_epoch = '0;
  endfunction

  // Whether some entry that the L1 may hold gives this answer.
  function automatic bit held_gives(lookup_req_t request, int region, lookup_rsp_t got);
    logic [VPN_W-1:0] vpn;
    entry_tag_t       tag;
    vpn = vpn_of(request.vaddr);
    tag = ctx_tag(ctx_normalize(request.ctx), '0);
    if (!held.exists(region)) return 0;
    for (int index = 0; index < held[region].size(); index++) begin
      if (((held[region][index].vpn ^ vpn) & size_mask(held[region][index].level)) != '0) continue;
      if (region < 0 && held[region][index].tag != tag) continue;
      if (model_answer(request, region, held[region][index].version) == got) return 1;
    end
    return 0;
  endfunction

  // SCOREBOARD
  typedef struct {
    bit           busy;
    lookup_req_t  request;
    longint       accepted;
    bit           is_local;
    lookup_rsp_t  local_expected;
    int           region;
  } pending_t;

  pending_t    pending[NUM_TAGS];
  int unsigned outstanding;
  int unsigned answered_local;
  int unsigned answered_in_two;
  int unsigned answered_later;
  int unsigned answered_old;
  int unsigned high_frame_answers;  // matched, with a frame bit above the VPN width
  longint      last_answer_cycle;

  function automatic bit answer_matches(lookup_rsp_t got, lookup_rsp_t expected);
    return got == expected;
  endfunction

  function automatic void record_accept(lookup_req_t request);
    pending_t entry;
    check(!pending[request.tag].busy, $sformatf("tag %0d accepted while outstanding", request.tag));
    entry.busy     = 1;
    entry.request  = request;
    entry.accepted = cycle;
    entry.is_local = local_answer(request, entry.local_expected);
    entry.region   = entry.is_local ? -1 : find_region(request.ctx, vpn_of(request.vaddr));
    pending[request.tag] = entry;
    outstanding++;
  endfunction

  function automatic void check_answer(lookup_rsp_t got);
    pending_t    entry;
    lookup_rsp_t expected;
    bit          matched;
    bit          old;
    region_c     region;
    if (!pending[got.tag].busy) begin
      check(0, $sformatf("answer for tag %0d with no lookup outstanding", got.tag));
      return;
    end
    entry = pending[got.tag];
    pending[got.tag].busy = 0;
    outstanding--;
    if (cycle == entry.accepted + 2) answered_in_two++;
    else answered_later++;

    if (entry.is_local) begin
      answered_local++;
      check(cycle == entry.accepted + 2,
            $sformatf("tag %0d local answer %0d cycles after accept", got.tag, cycle - entry.accepted));
      check(answer_matches(got, entry.local_expected),
            $sformatf("tag %0d local answer %p, expected %p", got.tag, got, entry.local_expected));
      return;
    end

    // hits and fill answers alike come from an entry that the L1 may hold
    if (cycle == entry.accepted + 2) held_hits++;
    check(held_gives(entry.request, entry.region, got),
          $sformatf("tag %0d %s %p accepted in cycle %0d: no translation that the L1 may hold gives it (region %0d)",
                    got.tag, (cycle == entry.accepted + 2) ? "hit" : "answer", got, entry.accepted, entry.region));

    if (entry.region < 0) begin
      expected = model_answer(entry.request, -1, 0);
      check(answer_matches(got, expected),
            $sformatf("tag %0d unmapped answer %p, expected %p", got.tag, got, expected));
      return;
    end

    region  = regions[entry.region];
    matched = 0;
    old     = 0;
    for (int version = region.versions.size() - 1; version >= 0; version--) begin
      if (region.versions[version].made <= cycle && cycle < region.versions[version].retired) begin
        expected = model_answer(entry.request, entry.region, version);
        if (answer_matches(got, expected)) begin
          matched = 1;
          old     = (version != region.versions.size() - 1);
          break;
        end
      end
    end
    if (old) answered_old++;
    if (matched && expected.fault == FAULT_NONE && expected.ppn[PPN_W-1:VPN_W] != '0) high_frame_answers++;
    if (!matched) begin
      expected = model_answer(entry.request, entry.region, region.versions.size() - 1);
    end
    check(matched, $sformatf("tag %0d answer %p, expected %p (region %0d, %0d versions)", got.tag, got,
                             expected, entry.region, region.versions.size()));
  endfunction

  // L2 AND SCHEDULER MODEL
  typedef struct {
    bit           busy;
    miss_req_t    request;
    longint       due;
    bit           snapshot;
    walk_result_t result;       // for a snapshot, taken when the miss arrived
    logic         from_walk;
    logic [EPOCH_W-1:0] epoch;
    int           region;       // translation of a snapshot, -1 for an unmapped page
    int           version;
  } miss_entry_t;

  miss_entry_t        misses[MSHRS];
  longint             credit_due[$];
  logic [EPOCH_W-1:0] epoch;
  int unsigned        credits_out;
  int unsigned        misses_seen;
  int unsigned        refetches_seen;
  int unsigned        stale_fills;
  int                 fill_delay_min;
  int                 fill_delay_max;
  int                 force_from_walk;  // -1 random, else the value
  int                 force_stale;      // fills left to send with a stale epoch
  bit                 exact_latency;
  bit                 random_stale;     // some fills carry a stale epoch
  bit                 force_snapshot;   // fills carry the translation and epoch of the miss's arrival

  function automatic int current_version(int index);
    return (index < 0) ? 0 : regions[index].versions.size() - 1;
  endfunction

  function automatic void receive_miss(miss_req_t request);
    miss_entry_t entry;
    bit          known;
    int          index;
    misses_seen++;
    if (request.refetch) refetches_seen++;
    check(32'(request.mshr) < MSHRS, "miss names an MSHR out of range");
    check(!misses[request.mshr].busy, $sformatf("miss on MSHR %0d while it is outstanding", request.mshr));
    check(credits_out < CREDITS, "miss sent without a credit");
    credits_out++;
    credit_due.push_back(cycle + 1 + random_below(6));

    for (int other = 0; other < MSHRS; other++) begin
      if (misses[other].busy && misses[other].request.vpn == request.vpn &&
          misses[other].request.ctx == request.ctx) begin
        check(0, "two misses outstanding for one page");
      end
    end

    known = 0;
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      if (pending[tag].busy && !pending[tag].is_local && vpn_of(pending[tag].request.vaddr) == request.vpn &&
          ctx_normalize(pending[tag].request.ctx) == request.ctx) begin
        known = 1;
      end
    end
    check(known, "miss for a page that no outstanding lookup wants");
    check(request.ctx == ctx_normalize(request.ctx), "miss context not normalized");

    entry.busy      = 1;
    entry.request   = request;
    entry.due       = exact_latency ? cycle + 7 :
                      cycle + fill_delay_min + random_below(fill_delay_max - fill_delay_min + 1);
    entry.from_walk = request.refetch ? 1'b1 :
                      (force_from_walk >= 0) ? logic'(force_from_walk) : logic'(chance(50));
    entry.snapshot  = force_snapshot || (!exact_latency && chance(40));
    entry.epoch     = epoch;
    index           = find_region(request.ctx, request.vpn);
    entry.result    = walk_answer(request.ctx, request.vpn, index, current_version(index), entry.from_walk);
    entry.region    = index;
    entry.version   = current_version(index);
    misses[request.mshr] = entry;
  endfunction

  // INVALIDATION MODEL
  bit     inv_pending;
  longint inv_sent;
  int     inv_region;   // region whose old version waits for the acknowledge, or -1
  int unsigned invs_done;

  // An address fence reaches a fault only through the first-stage PTE that
  // decided it, so a replaced fault without one is fenced without address.
  function automatic fence_t covering_fence(region_c region, content_t replaced);
    fence_t           fence;
    logic [VPN_W-1:0] vpn;
    ctx_t             ctx;
    fence        = {$urandom, $urandom, $urandom, $urandom};
    vpn          = region.vpn_base | (VPN_W'({$urandom, $urandom}) & ~size_mask(region.guest_level));
    ctx          = '0;
    ctx.s1_mode  = region.s1_mode;
    ctx.g_mode   = region.g_mode;
    fence.addr   = vaddr_of(ctx, vpn, 12'($urandom));
    fence.has_addr = chance(50) && (replaced.fault == FAULT_NONE || replaced.fault_s1_leaf);
    fence.has_asid = !region.is_global && chance(50);
    fence.asid     = region.asid;
    // a Bare VS stage has no translation for HFENCE.VVMA to order
    if (!region.v) begin
      fence.kind = FENCE_SFENCE_VMA;
    end else if (!region.vs_bare && chance(70)) begin
      fence.kind     = FENCE_HFENCE_VVMA;
      fence.has_vmid = 1'b1;
      fence.vmid     = region.vmid;
    end else begin
      fence.kind     = FENCE_HFENCE_GVMA;
      fence.has_vmid = chance(70);
      fence.vmid     = region.vmid;
    end
    return fence;
  endfunction

  // LOOKUP DRIVER STATE
  bit          lookup_held;
  int unsigned lookup_rate;
  lookup_req_t directed_queue[$];
  bit          inv_rate_on;
  bit          fence_queued;
  longint      fence_at;
  int          queued_target;
  bit          fence_on_fill;
  int          fence_on_fill_delay;
  fence_t      queued_fence;

  function automatic int free_tag();
    int unsigned start;
    start = $urandom % NUM_TAGS;
    for (int step = 0; step < NUM_TAGS; step++) begin
      if (!pending[(start + step) % NUM_TAGS].busy &&
          !(lookup_held && lookup.tag == TAG_W'((start + step) % NUM_TAGS))) begin
        return (start + step) % NUM_TAGS;
      end
    end
    return -1;
  endfunction

  // RESET HANDLING
  bit          in_reset;
  bit          after_reset;
  int unsigned resets_done;

  function automatic void abandon_all();
    for (int tag = 0; tag < NUM_TAGS; tag++) pending[tag].busy = 0;
    for (int mshr = 0; mshr < MSHRS; mshr++) misses[mshr].busy = 0;
    credit_due.delete();
    directed_queue.delete();
    credits_out = 0;
    outstanding = 0;
    epoch       = '0;
    if (inv_pending && inv_region >= 0) begin
      regions[inv_region].versions[regions[inv_region].versions.size() - 2].retired = cycle;
    end
    inv_pending = 0;
    inv_region  = -1;
    held_reset();
  endfunction

  // MONITOR
  // Everything is sampled at the rising edge, and inputs change at the falling edge.
  longint accept_of_last;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      check(!lookup_ready, "ready high in reset");
      check(!answer_valid, "answer in reset");
      check(!miss_valid, "miss in reset");
      check(!inv_ack, "acknowledge in reset");
    end else begin
      // an answer in the acknowledge cycle must already be new
      if (inv_ack) begin
        check(inv_pending, "acknowledge with no invalidation outstanding");
        check(cycle >= inv_sent + 2, "acknowledge in the cycle of the broadcast");
        if (inv_pending && inv_region >= 0) begin
          regions[inv_region].versions[regions[inv_region].versions.size() - 2].retired = cycle;
        end
        inv_pending = 0;
        inv_region  = -1;
        invs_done++;
        held_acknowledge();
      end
      // a fill in a broadcast cycle is judged before the broadcast and then covered by it
      if (fill_valid) held_fill(fill);
      if (inv_valid) held_broadcast(inv);
      if (answer_valid) begin
        check(last_answer_cycle != cycle, "two answers in one cycle");
        last_answer_cycle = cycle;
        check_answer(answer);
      end
      if (lookup_valid && lookup_ready) begin
        record_accept(lookup);
        accept_of_last = cycle;
        lookup_held = 0;
      end
      if (after_reset) begin
        check(lookup_valid && lookup_ready, "lookup not accepted in the first cycle after reset");
        after_reset = 0;
      end
      if (miss_valid) begin
        receive_miss(miss);
      end
      if (inv_pending) begin
        check(cycle < inv_sent + 16, "invalidation not acknowledged");
      end
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        if (pending[tag].busy && cycle - pending[tag].accepted > MAX_AGE) begin
          $fatal(1, "cycle %0d: tag %0d never answered", cycle, tag);
        end
      end
    end
    if (cycle > MAX_CYCLES) begin
      $fatal(1, "cycle watchdog expired");
    end
  end

  // EVENT COUNTS
  // Internal events that the random traffic should reach, printed at the end.
  int unsigned count_hit;
  int unsigned count_park;
  int unsigned count_cached_refetch;
  int unsigned count_fill_refetch;
  int unsigned count_filtered_hit;
  int unsigned count_inv_in_drain;
  int unsigned count_replaced;
  int unsigned dropped_installs;
  int unsigned dropped_left_valid;

  always @(posedge clk) begin
    if (rst_n) begin
      count_hit            += (dut.s1_answer_valid && !dut.s1_local) ? 1 : 0;
      count_park           += dut.s1_park ? 1 : 0;
      count_cached_refetch += (dut.s1_miss && dut.s1_refetch) ? 1 : 0;
      count_fill_refetch   += (dut.u_miss.drain_flagged != '0) ? 1 : 0;
      count_filtered_hit   += (dut.s1_valid_r && dut.read_hit && dut.read_covered) ? 1 : 0;
      count_inv_in_drain   += (dut.inv_valid_r && dut.drain_busy) ? 1 : 0;
      count_replaced       += (dut.u_array.replaced != '0) ? 1 : 0;
    end
  end

  // a dropped install leaves its victim invalid
  logic                        drop_r;
  logic [$clog2(ENTRIES)-1:0] drop_victim_r;

  always @(posedge clk) begin
    drop_r        <= rst_n && dut.install_valid && dut.install_drop;
    drop_victim_r <= dut.u_array.victim;
    if (rst_n && dut.install_valid && dut.install_drop) dropped_installs++;
    if (rst_n && drop_r && dut.u_array.valid_r[drop_victim_r]) begin
      dropped_left_valid++;
      check(0, $sformatf("dropped install left entry %0d valid", drop_victim_r));
    end
  end

  // DRIVERS
  task automatic drive_inputs();
    int tag;
    int due_index;
    int pick;
    // credits back from the scheduler
    miss_credit = 1'b0;
    if (credit_due.size() != 0 && credit_due[0] <= cycle && !in_reset) begin
      void'(credit_due.pop_front());
      miss_credit = 1'b1;
      credits_out--;
    end

    // fill, at most one per cycle
    fill_valid = 1'b0;
    fill       = {$urandom, $urandom, $urandom, $urandom, $urandom};
    due_index  = -1;
    pick       = $urandom % MSHRS;
    for (int step = 0; step < MSHRS; step++) begin
      int mshr;
      mshr = (pick + step) % MSHRS;
      if (misses[mshr].busy && misses[mshr].due <= cycle && due_index < 0 && !in_reset) begin
        due_index = mshr;
      end
    end
    if (due_index >= 0) begin
      miss_entry_t entry;
      int          index;
      entry = misses[due_index];
      misses[due_index].busy = 0;
      fill_valid     = 1'b1;
      fill.mshr      = MSHR_W'(due_index);
      fill.from_walk = entry.from_walk;
      fill_miss = entry.request;
      if (entry.snapshot) begin
        fill.result  = entry.result;
        fill.epoch   = entry.epoch;
        fill_region  = entry.region;
        fill_version = entry.version;
      end else begin
        index        = find_region(entry.request.ctx, entry.request.vpn);
        fill.result  = walk_answer(entry.request.ctx, entry.request.vpn, index, current_version(index),
                                   entry.from_walk);
        fill.epoch   = epoch;
        fill_region  = index;
        fill_version = current_version(index);
      end
      // A forced epoch is older than the one the translation was read in,
      // and stays within the sixteen that the L1 can tell apart, so that a
      // fill which the L1 keeps by its history is still a legal answer.
      if (force_stale > 0 || (random_stale && chance(3))) begin
        int unsigned behind;
        behind = int'(EPOCH_W'(epoch - fill.epoch));
        if (behind < 14) begin
          if (force_stale > 0) force_stale--;
          fill.epoch = fill.epoch - EPOCH_W'(1 + random_below(14 - behind));
        end
      end
      if (fill.epoch != epoch) stale_fills++;
      if (fence_on_fill) begin
        fence_on_fill = 0;
        fence_queued  = 1;
        fence_at      = cycle + fence_on_fill_delay;
      end
    end

    // invalidation, after the fill so that a fill in the same cycle keeps its own version
    inv_valid = 1'b0;
    inv       = {$urandom, $urandom, $urandom, $urandom};
    if (!in_reset && !inv_pending && fence_queued && cycle >= fence_at) begin
      send_invalidation(queued_target, queued_target < 0, queued_fence);
      fence_queued = 0;
    end else if (!in_reset && !inv_pending && !fence_queued && chance(1) && inv_rate_on) begin
      send_invalidation(-2, 0, '0);
    end

    // lookup
    if (!lookup_held) begin
      lookup_valid = 1'b0;
      lookup       = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      if (!in_reset && (directed_queue.size() != 0 || after_reset || chance(lookup_rate))) begin
        tag = free_tag();
        if (tag >= 0) begin
          if (directed_queue.size() != 0) begin
            lookup = directed_queue.pop_front();
          end else begin
            lookup = random_lookup(random_below(NUM_CTX), -1);
          end
          lookup.tag   = TAG_W'(tag);
          lookup_valid = 1'b1;
          lookup_held  = 1;
        end
      end
    end
  endtask

  // Sends one invalidation. A region index changes that region and covers it,
  // -2 picks at random, and -1 sends a fence that changes nothing.
  task automatic send_invalidation(int target, bit use_given, fence_t given);
    region_c region;
    fence_t  fence;
    if (target == -2) begin
      target = chance(70) ? random_below(regions.size()) : -1;
    end
    if (target >= 0) begin
      region = regions[target];
      region.versions[region.versions.size() - 1].retired = NEVER;
      region.versions.push_back('{made: cycle, retired: NEVER, content: random_content(region)});
      fence = covering_fence(region, region.versions[region.versions.size() - 2].content);
    end else begin
      fence = {$urandom, $urandom, $urandom, $urandom};
      fence.kind = fence_e'($urandom % 3);
    end
    if (use_given) fence = given;
    epoch       = epoch + 1'b1;
    inv_valid   = 1'b1;
    inv.epoch   = epoch;
    inv.fence   = fence;
    inv_pending = 1;
    inv_sent    = cycle;
    inv_region  = target;
  endtask

  task automatic step(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      drive_inputs();
    end
  endtask

  task automatic wait_idle(int limit);
    int waited;
    waited = 0;
    while ((outstanding != 0 || lookup_held || inv_pending || fence_queued || directed_queue.size() != 0) &&
           waited < limit) begin
      step(1);
      waited++;
    end
    check(outstanding == 0 && !lookup_held,
          $sformatf("traffic did not drain: %0d outstanding, held %0d, fence %0d/%0d, %0d queued", outstanding,
                    lookup_held, inv_pending, fence_queued, directed_queue.size()));
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n        = 1'b0;
    in_reset     = 1;
    lookup_valid = 1'b0;
    lookup_held  = 0;
    fill_valid   = 1'b0;
    inv_valid    = 1'b0;
    miss_credit  = 1'b0;
    abandon_all();
    repeat (cycles) @(negedge clk);
    rst_n       = 1'b1;
    in_reset    = 0;
    after_reset = 1;
    resets_done++;
    drive_inputs();
  endtask

  // DIRECTED CASES
  // A lookup request for a region and context whose answer under the current
  // version has the wanted fault kind.
  function automatic bit find_request(fault_e want, bit want_refetch, output lookup_req_t request,
                                      output int index);
    lookup_rsp_t expected;
    region_c     region;
    for (int attempt = 0; attempt < 4000; attempt++) begin
      int context_index;
      context_index = 1 + random_below(NUM_CTX - 1);
      if (context_regions[context_index].size() == 0) continue;
      request = random_lookup(context_index, context_regions[context_index][
          random_below(context_regions[context_index].size())]);
      if (local_answer(request, expected)) continue;
      index = find_region(request.ctx, vpn_of(request.vaddr));
      if (index < 0) continue;
      region   = regions[index];
      if (region.versions[region.versions.size() - 1].content.fault != FAULT_NONE) continue;
      expected = model_answer(request, index, region.versions.size() - 1);
      if (expected.fault != want) continue;
      if (want_refetch) begin
        lookup_req_t granted;
        if (!(request.ctx.v && request.ctx.g_mode != MODE_BARE)) continue;
        if (request.ctx.s1_mode != MODE_BARE &&
            !first_stage_allows(request, region.versions[region.versions.size() - 1].content.s1_perm)) begin
          continue;
        end
        granted = request;
        granted.access = ACCESS_LOAD;
        granted.hlvx = 0;
        if (model_answer(granted, index, region.versions.size() - 1).fault != FAULT_NONE) continue;
      end
      return 1;
    end
    return 0;
  endfunction

  task automatic issue(lookup_req_t request, int count);
    repeat (count) directed_queue.push_back(request);
    while (directed_queue.size() != 0 || lookup_held) step(1);
  endtask

  task automatic send_fence(fence_t fence);
    queued_fence  = fence;
    queued_target = -1;
    fence_queued  = 1;
    fence_at      = cycle;
    while (fence_queued || inv_pending) step(1);
  endtask

  // Empties the L1 with one fence for each virtualization mode.
  task automatic flush_all();
    fence_t fence;
    fence          = '0;
    fence.kind     = FENCE_SFENCE_VMA;
    send_fence(fence);
    fence.kind     = FENCE_HFENCE_GVMA;
    send_fence(fence);
  endtask

  task automatic directed_latency();
    lookup_req_t request;
    int          index;
    longint      accepted;
    int unsigned baseline;
    wait_idle(3000);
    if (!find_request(FAULT_NONE, 0, request, index)) begin
      check(0, "no translation found for the latency case");
      return;
    end
    flush_all();
    exact_latency   = 1;
    force_from_walk = 0;
    issue(request, 1);
    accepted = accept_of_last;
    wait_idle(200);
    check(last_answer_cycle == accepted + 10,
          $sformatf("L2 hit answered %0d cycles after accept, target 10", last_answer_cycle - accepted));

    // the page is now cached, so back-to-back hits answer in two cycles
    baseline = answered_in_two;
    issue(request, 8);
    wait_idle(200);
    check(answered_in_two == baseline + 8, "cached page not answered two cycles after accept");
    exact_latency   = 0;
    force_from_walk = -1;
  endtask

  task automatic directed_coalesce();
    lookup_req_t request;
    int          index;
    int unsigned baseline;
    wait_idle(3000);
    if (!find_request(FAULT_NONE, 0, request, index)) return;
    flush_all();
    fill_delay_min = 40;
    fill_delay_max = 40;
    baseline = misses_seen;
    issue(request, 3);
    wait_idle(500);
    check(misses_seen == baseline + 1, $sformatf("%0d misses sent for one page", misses_seen - baseline));
    fill_delay_min = 2;
    fill_delay_max = 30;
  endtask

  task automatic directed_refetch();
    lookup_req_t request;
    lookup_req_t granted;
    int          index;
    int unsigned baseline;
    wait_idle(3000);
    if (!find_request(FAULT_GUEST_PAGE, 1, request, index)) begin
      $display("tb_l1_tlb: no G-stage-only denial in this seed's table, refetch case skipped");
      return;
    end
    flush_all();
    force_from_walk = 0;
    baseline = refetches_seen;
    issue(request, 1);
    wait_idle(500);
    check(refetches_seen == baseline + 1, "L2 hit with a G-stage denial not refetched");

    // cache the page with an allowed access, then hit it with the denied one
    granted = request;
    granted.access = ACCESS_LOAD;
    granted.hlvx   = 0;
    issue(granted, 1);
    wait_idle(500);
    baseline = refetches_seen;
    issue(request, 1);
    wait_idle(500);
    check(refetches_seen == baseline + 1, "cached G-stage denial not refetched");
    force_from_walk = -1;
  endtask

  // Slow fills hold every MSHR while lookups keep coming, and a few fills carry a stale epoch.
  task automatic directed_pressure();
    wait_idle(3000);
    fill_delay_min = 150;
    fill_delay_max = 250;
    force_stale    = 3;
    lookup_rate    = 60;
    step(600);
    lookup_rate    = 0;
    wait_idle(3000);
    check(force_stale == 0, "stale fills not sent");
    force_stale    = 0;
    fill_delay_min = 2;
    fill_delay_max = 30;
  endtask

  // A superpage entry serves every 4 KiB page inside it.
  task automatic directed_superpage();
    lookup_req_t request;
    lookup_req_t other;
    int          index;
    int unsigned baseline;
    int unsigned found;
    found = 0;
    for (int attempt = 0; attempt < 200 && found == 0; attempt++) begin
      if (find_request(FAULT_NONE, 0, request, index) && regions[index].level != LEVEL_4K) found = 1;
    end
    if (found == 0) begin
      $display("tb_l1_tlb: no superpage translation in this seed's table, superpage case skipped");
      return;
    end
    wait_idle(3000);
    flush_all();
    issue(request, 1);
    wait_idle(500);
    other = request;
    other.vaddr[PAGE_OFFSET_W+LEVEL_VPN_W-1:PAGE_OFFSET_W] = ~request.vaddr[PAGE_OFFSET_W+LEVEL_VPN_W-1:PAGE_OFFSET_W];
    baseline = answered_in_two;
    issue(other, 1);
    wait_idle(500);
    check(answered_in_two == baseline + 1, "other page of a cached superpage not answered in two cycles");
  endtask

  // A cached page is looked up every cycle while a fence that changes it lands
  // at each position of the pipeline.
  task automatic directed_fence_race();
    lookup_req_t request;
    int          index;
    for (int offset = 0; offset < 6; offset++) begin
      wait_idle(3000);
      if (!find_request(FAULT_NONE, 0, request, index)) return;
      issue(request, 1);
      wait_idle(500);
      for (int count = 0; count < 14; count++) directed_queue.push_back(request);
      step(3 + offset);
      queued_target = index;
      fence_queued  = 1;
      fence_at      = cycle;
      wait_idle(1000);
    end
  endtask

  // Several lookups wait on one slow miss, and a fence that changes the page
  // lands a few cycles after the fill, while the waiters are being answered.
  task automatic directed_drain_fence();
    lookup_req_t request;
    int          index;
    for (int offset = 0; offset < 4; offset++) begin
      wait_idle(3000);
      if (!find_request(FAULT_NONE, 0, request, index)) return;
      flush_all();
      fill_delay_min      = 30;
      fill_delay_max      = 30;
      queued_target       = index;
      fence_on_fill       = 1;
      fence_on_fill_delay = offset;
      for (int count = 0; count < 6; count++) directed_queue.push_back(request);
      wait_idle(1000);
      fill_delay_min = 2;
      fill_delay_max = 30;
    end
  endtask

  // A fill that arrives with a covering broadcast is installed as a drop in
  // the next cycle. With the array full, that install lands on the rotating
  // victim, which must come out invalid rather than keep its old valid bit
  // under the stale tag. One lookup waits on the miss, so that no held answer
  // sends the miss again, whose install would replace the stale entry before
  // the page is looked up after the acknowledge.
  int unsigned full_drop_exposed;
  int          full_drop_spares[$];

  task automatic directed_full_drop();
    localparam int SPARE_OWNER = 1;  // V=0, Sv39, ASID 0x11
    lookup_req_t request;
    lookup_req_t target;
    int          index;
    int          target_index;
    int unsigned drops;
    int unsigned misses;
    full_drop_exposed = 0;
    for (int round = 0; round < 4; round++) begin
      wait_idle(3000);
      if (!find_request(FAULT_NONE, 0, target, target_index)) return;
      flush_all();

      // fill the array with other pages
      for (int attempt = 0; attempt < 40 * ENTRIES && !(&dut.u_array.valid_r); attempt++) begin
        if (!find_request(FAULT_NONE, 0, request, index)) break;
        if (index == target_index) continue;
        issue(request, 1);
        wait_idle(500);
      end

      // Pages made for the case fill what the table's pages leave, because a
      // table can map fewer distinct pages than the array holds. They are kept
      // for later rounds.
      for (int spare = 0; spare < ENTRIES && !(&dut.u_array.valid_r); spare++) begin
        if (spare == full_drop_spares.size()) begin
          index = add_directed_region(SPARE_OWNER, 1'b0);
          if (index < 0) break;
          full_drop_spares.push_back(index);
        end
        if (!directed_load(SPARE_OWNER, full_drop_spares[spare], request)) break;
        issue(request, 1);
        wait_idle(500);
      end
      check(&dut.u_array.valid_r, $sformatf("full drop round %0d: the array did not fill", round));

      // miss on the target with a fence in the fill's cycle
      drops               = dropped_installs;
      misses              = misses_seen;
      fill_delay_min      = 20;
      fill_delay_max      = 20;
      queued_target       = target_index;
      fence_on_fill       = 1;
      fence_on_fill_delay = 0;
      directed_queue.push_back(target);
      wait_idle(1000);
      check(dropped_installs > drops, $sformatf("full drop round %0d: no install was dropped", round));
      if (misses_seen == misses + 1) full_drop_exposed++;

      // the page again, which the scoreboard fails if it hits the dropped install
      issue(target, 2);
      wait_idle(1000);
      fill_delay_min = 2;
      fill_delay_max = 30;
    end
    check(full_drop_exposed != 0, "full drop: every round sent the miss again before the page was looked up");
    $display("tb_l1_tlb: full drop: %0d of 4 rounds looked the page up with no miss sent again", full_drop_exposed);
  endtask

  // With every MSHR busy on slow misses, hits to a cached page are still
  // accepted every cycle and answered in two, with or without a G stage.
  task automatic directed_hit_under_miss(bit g_stage);
    lookup_req_t cached;
    lookup_req_t missing;
    int          index;
    int unsigned found;
    int unsigned baseline;
    longint      first_accept;
    found = 0;
    for (int attempt = 0; attempt < 200 && found == 0; attempt++) begin
      if (find_request(FAULT_NONE, 0, cached, index) &&
          ((cached.ctx.v && cached.ctx.g_mode != MODE_BARE) == g_stage)) begin
        found = 1;
      end
    end
    if (found == 0) begin
      check(0, $sformatf("no translation for the hit under miss case (G stage %0d)", g_stage));
      return;
    end
    wait_idle(3000);
    flush_all();
    issue(cached, 1);
    wait_idle(500);
    fill_delay_min = 200;
    fill_delay_max = 200;
    for (int count = 0; count < MSHRS; count++) begin
      void'(find_request(FAULT_NONE, 0, missing, index));
      missing.vaddr[PAGE_OFFSET_W+3:PAGE_OFFSET_W] = 4'(count);
      issue(missing, 1);
    end
    step(4);
    baseline     = answered_in_two;
    first_accept = cycle + 1;
    issue(cached, 8);
    check(accept_of_last == first_accept + 7,
          $sformatf("hits under misses not accepted every cycle (G stage %0d)", g_stage));
    step(3);
    check(answered_in_two == baseline + 8,
          $sformatf("hits under misses not answered in two cycles (G stage %0d)", g_stage));
    wait_idle(1000);
    fill_delay_min = 2;
    fill_delay_max = 30;
  endtask

  // A region with full permissions, 4 KiB unless a level is given, made for a directed case, or -1 if no
  // free address was found.
  function automatic int add_directed_region(int owner, bit is_global, level_e level = LEVEL_4K);
    region_c  region;
    content_t content;
    ctx_t     ctx;
    bit       clash;
    ctx = contexts[owner];
    for (int attempt = 0; attempt < 200; attempt++) begin
      region             = new();
      region.v           = ctx.v;
      region.vmid        = ctx.v ? ctx.vmid : '0;
      region.vs_bare     = ctx.v && (ctx.s1_mode == MODE_BARE);
      region.asid        = region.vs_bare ? '0 : ctx.asid;
      region.is_global   = is_global && !region.vs_bare;
      region.s1_mode     = ctx.s1_mode;
      region.g_mode      = ctx.v ? ctx.g_mode : MODE_BARE;
      region.level       = level;
      region.guest_level = level;
      region.vpn_base    = random_vpn(ctx, level);
      clash = 0;
      foreach (regions[index]) begin
        if (regions_overlap(regions[index], region)) clash = 1;
      end
      if (!clash) begin
        content               = random_content(region);
        content.fault         = FAULT_NONE;
        content.implicit      = 1'b0;
        content.s1_perm_valid = 1'b0;
        content.s1_perm       = '{r: 1'b1, w: 1'b1, x: 1'b1, u: 1'b1};
        content.g_perm        = '{r: 1'b1, w: 1'b1, x: 1'b1, u: 1'b1};
        region.versions.push_back('{made: cycle, retired: NEVER, content: content});
        regions.push_back(region);
        return regions.size() - 1;
      end
    end
    return -1;
  endfunction

  // A user-mode load of a directed region that the L1 cannot settle alone.
  function automatic bit directed_load(int owner, int index, output lookup_req_t request);
    lookup_rsp_t expected;
    for (int attempt = 0; attempt < 100; attempt++) begin
      request          = random_lookup(owner, index);
      request.access   = ACCESS_LOAD;
      request.priv_s   = 1'b0;
      request.hlvx     = 1'b0;
      request.prefetch = 1'b0;
      if (!local_answer(request, expected) && find_region(request.ctx, vpn_of(request.vaddr)) == index) return 1;
    end
    return 0;
  endfunction

  // An ASID fence leaves global translations and those of other ASIDs cached,
  // and removes the fenced ASID's own. Both virtualization modes are run, with
  // the global entry tagged by the fenced ASID.
  localparam int FENCED = 0;
  localparam int GLOBAL = 1;
  localparam int OTHER  = 2;

  task automatic directed_asid_fence();
    int          owner[3];
    int          index[3];
    lookup_req_t request[3];
    string       label[3];
    fence_t      fence;
    int unsigned in_two;
    int unsigned misses;
    bit          stale_before;
    label = '{"fenced ASID", "global", "other ASID"};

    // Stale fills are turned off here, because the L1 sends a stale fill's miss
    // again and this case counts misses exactly.
    stale_before = random_stale;
    random_stale = 0;
    for (int virtualized = 0; virtualized < 2; virtualized++) begin
      if (virtualized) owner = '{4, 4, 5};
      else owner = '{1, 1, 2};
      index[FENCED] = add_directed_region(owner[FENCED], 1'b0);
      index[GLOBAL] = add_directed_region(owner[GLOBAL], 1'b1);
      index[OTHER]  = add_directed_region(owner[OTHER], 1'b0);
      if (index[FENCED] < 0 || index[GLOBAL] < 0 || index[OTHER] < 0) begin
        check(0, "no free pages for the ASID fence case");
        random_stale = stale_before;
        return;
      end
      for (int entry = 0; entry < 3; entry++) begin
        if (!directed_load(owner[entry], index[entry], request[entry])) begin
          check(0, $sformatf("no %s load for the ASID fence case", label[entry]));
          random_stale = stale_before;
          return;
        end
      end
      check(contexts[owner[OTHER]].asid != contexts[owner[FENCED]].asid, "ASID fence case needs two ASIDs");

      wait_idle(3000);
      flush_all();
      for (int entry = 0; entry < 3; entry++) begin
        issue(request[entry], 1);
        wait_idle(500);
      end
      for (int entry = 0; entry < 3; entry++) begin
        in_two = answered_in_two;
        issue(request[entry], 1);
        wait_idle(500);
        check(answered_in_two == in_two + 1, $sformatf("%s page not cached before the ASID fence", label[entry]));
      end

      fence          = '0;
      fence.kind     = virtualized ? FENCE_HFENCE_VVMA : FENCE_SFENCE_VMA;
      fence.has_asid = 1'b1;
      fence.asid     = contexts[owner[FENCED]].asid;
      fence.has_vmid = 1'(virtualized);
      fence.vmid     = contexts[owner[FENCED]].vmid;
      send_fence(fence);

      for (int entry = GLOBAL; entry <= OTHER; entry++) begin
        in_two = answered_in_two;
        misses = misses_seen;
        issue(request[entry], 1);
        wait_idle(500);
        check(answered_in_two == in_two + 1 && misses_seen == misses && last_answer_cycle == accept_of_last + 2,
              $sformatf("%s page not answered in two cycles after an ASID fence (V=%0d)", label[entry],
                        virtualized));
      end
      in_two = answered_in_two;
      misses = misses_seen;
      issue(request[FENCED], 1);
      wait_idle(500);
      check(misses_seen == misses + 1 && answered_in_two == in_two,
            $sformatf("fenced ASID page still cached after its fence was acknowledged (V=%0d)", virtualized));
    end
    random_stale = stale_before;
  endtask

  // EPOCH HISTORY CASES
  // The miss is answered 60 cycles late with the translation and epoch of its
  // arrival, after the given broadcasts, which change no page. The L1 keeps
  // the answer when it holds every broadcast since the answer's epoch and
  // none covers it, and otherwise drops it and sends the miss again.
  int unsigned history_cases;

  function automatic fence_t make_fence(fence_e kind, bit has_addr, logic [XLEN-1:0] addr, bit has_asid,
                                        logic [ASID_W-1:0] asid, bit has_vmid, logic [VMID_W-1:0] vmid);
    fence_t fence;
    fence          = '0;
    fence.kind     = kind;
    fence.has_addr = has_addr;
    fence.addr     = addr;
    fence.has_asid = has_asid;
    fence.asid     = asid;
    fence.has_vmid = has_vmid;
    fence.vmid     = vmid;
    return fence;
  endfunction

  task automatic history_case(string label, lookup_req_t request, fence_t fences[$], bit expect_keep);
    int unsigned misses;
    int unsigned answers;
    int          waited;
    wait_idle(3000);
    flush_all();
    fill_delay_min = 60;
    fill_delay_max = 60;
    force_snapshot = 1;
    misses         = misses_seen;
    answers        = answered_later;
    issue(request, 1);
    waited = 0;
    while (misses_seen == misses && waited < 50) begin
      step(1);
      waited++;
    end
    check(misses_seen == misses + 1, $sformatf("history case %s: no miss sent", label));
    foreach (fences[index]) send_fence(fences[index]);
    wait_idle(1000);
    check(answered_later == answers + 1, $sformatf("history case %s: lookup not answered once", label));
    check(misses_seen == misses + (expect_keep ? 1 : 2),
          $sformatf("history case %s: %0d misses, expected %0d (answer %s)", label, misses_seen - misses,
                    expect_keep ? 1 : 2, expect_keep ? "kept" : "dropped"));
    force_snapshot = 0;
    fill_delay_min = 2;
    fill_delay_max = 30;
    history_cases++;
  endtask

  // A load of a page that no region maps, which faults in the walk.
  function automatic bit unmapped_load(int owner, output lookup_req_t request);
    lookup_rsp_t      expected;
    logic [VPN_W-1:0] vpn;
    for (int attempt = 0; attempt < 200; attempt++) begin
      request          = random_lookup(owner, -1);
      vpn              = random_vpn(contexts[owner], LEVEL_4K);
      request.vaddr    = vaddr_of(contexts[owner], vpn, 12'($urandom));
      request.access   = ACCESS_LOAD;
      request.priv_s   = 1'b0;
      request.hlvx     = 1'b0;
      request.prefetch = 1'b0;
      if (!local_answer(request, expected) && find_region(request.ctx, vpn) < 0) return 1;
    end
    return 0;
  endfunction

  task automatic directed_history();
    localparam int BARE_OWNER  = 2;  // V=0, Sv48, ASID 0x22
    localparam int OTHER_OWNER = 3;  // V=0, Sv48, ASID 0x33
    localparam int GUEST_OWNER = 4;  // V=1, VMID 5, ASID 0x11
    localparam int OTHER_GUEST = 6;  // V=1, VMID 6
    localparam int BARE_GUEST  = 7;  // V=1, vsatp Bare, VMID 6
    int               index[4];
    lookup_req_t      plain;
    lookup_req_t      global_load;
    lookup_req_t      guest;
    lookup_req_t      fault;
    lookup_req_t      bare;
    lookup_req_t      bare_fault;
    logic [VMID_W-1:0] bare_vmid;
    logic [XLEN-1:0]  away;
    logic [ASID_W-1:0] asid;
    logic [ASID_W-1:0] other_asid;
    logic [VMID_W-1:0] vmid;
    logic [VMID_W-1:0] other_vmid;
    bit               stale_before;

    stale_before = random_stale;
    random_stale = 0;
    index[0] = add_directed_region(BARE_OWNER, 1'b0);
    index[1] = add_directed_region(BARE_OWNER, 1'b1);
    index[2] = add_directed_region(GUEST_OWNER, 1'b0);
    index[3] = add_directed_region(BARE_GUEST, 1'b0);
    if (index[0] < 0 || index[1] < 0 || index[2] < 0 || index[3] < 0 ||
        !directed_load(BARE_OWNER, index[0], plain) || !directed_load(BARE_OWNER, index[1], global_load) ||
        !directed_load(GUEST_OWNER, index[2], guest) || !unmapped_load(BARE_OWNER, fault) ||
        !directed_load(BARE_GUEST, index[3], bare) || !unmapped_load(BARE_GUEST, bare_fault)) begin
      check(0, "no pages for the history cases");
      random_stale = stale_before;
      return;
    end
    asid       = contexts[BARE_OWNER].asid;
    other_asid = contexts[OTHER_OWNER].asid;
    vmid       = contexts[GUEST_OWNER].vmid;
    other_vmid = contexts[OTHER_GUEST].vmid;
    bare_vmid  = contexts[BARE_GUEST].vmid;
    away       = plain.vaddr ^ (XLEN'(1) << (PAGE_OFFSET_W + 3));

    // one broadcast late
    history_case("address of another page", plain,
                 '{make_fence(FENCE_SFENCE_VMA, 1, away, 1, asid, 0, 0)}, 1);
    history_case("address of the page", plain,
                 '{make_fence(FENCE_SFENCE_VMA, 1, plain.vaddr, 1, asid, 0, 0)}, 0);
    history_case("other ASID", plain, '{make_fence(FENCE_SFENCE_VMA, 0, 0, 1, other_asid, 0, 0)}, 1);
    history_case("own ASID", plain, '{make_fence(FENCE_SFENCE_VMA, 0, 0, 1, asid, 0, 0)}, 0);
    history_case("global page, own ASID", global_load,
                 '{make_fence(FENCE_SFENCE_VMA, 0, 0, 1, asid, 0, 0)}, 1);
    history_case("global page, address and ASID", global_load,
                 '{make_fence(FENCE_SFENCE_VMA, 1, global_load.vaddr, 1, asid, 0, 0)}, 1);
    history_case("global page, address", global_load,
                 '{make_fence(FENCE_SFENCE_VMA, 1, global_load.vaddr, 0, 0, 0, 0)}, 0);
    history_case("V=0 page, GVMA", plain, '{make_fence(FENCE_HFENCE_GVMA, 0, 0, 0, 0, 0, 0)}, 1);
    history_case("guest page, other VMID", guest,
                 '{make_fence(FENCE_HFENCE_VVMA, 1, guest.vaddr, 0, 0, 1, other_vmid)}, 1);
    history_case("guest page, own VMID", guest,
                 '{make_fence(FENCE_HFENCE_VVMA, 1, guest.vaddr, 0, 0, 1, vmid)}, 0);
    history_case("guest page, GVMA of its VMID", guest,
                 '{make_fence(FENCE_HFENCE_GVMA, 1, away, 0, 0, 1, vmid)}, 0);
    history_case("guest page, GVMA of another VMID", guest,
                 '{make_fence(FENCE_HFENCE_GVMA, 0, 0, 0, 0, 1, other_vmid)}, 1);
    history_case("guest page, SFENCE", guest, '{make_fence(FENCE_SFENCE_VMA, 0, 0, 0, 0, 0, 0)}, 1);
    force_fault_level = LEVEL_4K;
    history_case("4 KiB fault, address of another page", fault,
                 '{make_fence(FENCE_SFENCE_VMA, 1, away, 1, asid, 0, 0)}, 1);
    force_fault_level = -1;
    history_case("fault, other ASID", fault, '{make_fence(FENCE_SFENCE_VMA, 0, 0, 1, other_asid, 0, 0)}, 1);
    history_case("fault, guest fence", fault, '{make_fence(FENCE_HFENCE_VVMA, 0, 0, 0, 0, 1, vmid)}, 1);

    // a Bare VS stage goes with HFENCE.GVMA alone
    history_case("Bare VS page, VVMA of the page", bare,
                 '{make_fence(FENCE_HFENCE_VVMA, 1, bare.vaddr, 0, 0, 1, bare_vmid)}, 1);
    history_case("Bare VS page, VVMA of its VMID", bare,
                 '{make_fence(FENCE_HFENCE_VVMA, 0, 0, 0, 0, 1, bare_vmid)}, 1);
    history_case("Bare VS page, GVMA of its VMID", bare,
                 '{make_fence(FENCE_HFENCE_GVMA, 0, 0, 0, 0, 1, bare_vmid)}, 0);
    history_case("Bare VS fault, VVMA of the page", bare_fault,
                 '{make_fence(FENCE_HFENCE_VVMA, 1, bare_fault.vaddr, 0, 0, 1, bare_vmid)}, 1);
    history_case("Bare VS fault, VVMA of its VMID", bare_fault,
                 '{make_fence(FENCE_HFENCE_VVMA, 0, 0, 0, 0, 1, bare_vmid)}, 1);
    history_case("Bare VS fault, GVMA of its VMID", bare_fault,
                 '{make_fence(FENCE_HFENCE_GVMA, 0, 0, 0, 0, 1, bare_vmid)}, 0);

    // two broadcasts late
    history_case("two, neither covers", plain,
                 '{make_fence(FENCE_SFENCE_VMA, 1, away, 1, asid, 0, 0),
                   make_fence(FENCE_SFENCE_VMA, 0, 0, 1, other_asid, 0, 0)}, 1);
    history_case("two, the older covers", plain,
                 '{make_fence(FENCE_SFENCE_VMA, 0, 0, 1, asid, 0, 0),
                   make_fence(FENCE_SFENCE_VMA, 1, away, 1, asid, 0, 0)}, 0);
    history_case("two, the newer covers", guest,
                 '{make_fence(FENCE_HFENCE_GVMA, 0, 0, 0, 0, 1, other_vmid),
                   make_fence(FENCE_HFENCE_VVMA, 0, 0, 0, 0, 1, vmid)}, 0);
    history_case("two, fault of another context", fault,
                 '{make_fence(FENCE_HFENCE_GVMA, 0, 0, 0, 0, 0, 0),
                   make_fence(FENCE_SFENCE_VMA, 0, 0, 1, other_asid, 0, 0)}, 1);

    // older than the history
    history_case("three, none covers", plain,
                 '{make_fence(FENCE_SFENCE_VMA, 1, away, 1, asid, 0, 0),
                   make_fence(FENCE_SFENCE_VMA, 0, 0, 1, other_asid, 0, 0),
                   make_fence(FENCE_HFENCE_GVMA, 0, 0, 0, 0, 0, 0)}, 0);
    random_stale = stale_before;
  endtask

  // FAULT REGION CASES
  // A fault stands for the region that its stopping PTE maps. An older fault
  // answer is dropped after an address fence inside that region or a fence of
  // its address space without address, and kept after an address fence of a
  // page outside the region. The expected outcome is the content model's.
  function automatic held_t fault_entry(lookup_req_t request, level_e level, bit s1_leaf, bit is_global);
    held_t entry;
    entry.version     = 0;
    entry.level       = LEVEL_4K;
    entry.guest_level = LEVEL_4K;
    entry.covered     = 0;
    entry.fault       = 1'b1;
    entry.fault_level = level;
    entry.fault_s1_leaf = s1_leaf;
    entry.is_global   = is_global;
    entry.vpn         = vpn_of(request.vaddr);
    entry.tag         = ctx_tag(ctx_normalize(request.ctx), '0);
    return entry;
  endfunction

  // An address inside the region of the given level, on another page where
  // the region has more than one, or on a page just outside it.
  function automatic logic [XLEN-1:0] region_address(lookup_req_t request, level_e level, bit in_region);
    logic [VPN_W-1:0] vpn;
    int unsigned      flip;
    vpn = vpn_of(request.vaddr);
    if (in_region) begin
      if (level != LEVEL_4K) vpn[random_below(LEVEL_VPN_W * int'(level))] ^= 1'b1;
    end else begin
      flip = LEVEL_VPN_W * int'(level) + random_below(LEVEL_VPN_W);
      vpn[flip] ^= 1'b1;
    end
    return vaddr_of(request.ctx, vpn, 12'($urandom));
  endfunction

  function automatic fence_t fault_fence(lookup_req_t request, bit has_addr, logic [XLEN-1:0] addr);
    if (request.ctx.v) begin
      return make_fence(FENCE_HFENCE_VVMA, has_addr, addr, 1, request.ctx.asid, 1, request.ctx.vmid);
    end
    return make_fence(FENCE_SFENCE_VMA, has_addr, addr, 1, request.ctx.asid, 0, 0);
  endfunction

  int unsigned fault_region_cases;

  task automatic fault_region_case(string label, lookup_req_t request, level_e level, bit s1_leaf,
                                   bit is_global, fence_t fence, bit intended_keep);
    bit expect_keep;
    expect_keep = !held_covered(fence, fault_entry(request, level, s1_leaf, is_global));
    check(expect_keep == intended_keep,
          $sformatf("fault region case %s: the model %s the answer", label, expect_keep ? "keeps" : "drops"));
    force_fault_level   = int'(level);
    force_fault_s1_leaf = int'(s1_leaf);
    force_fault_global  = int'(is_global);
    history_case(label, request, '{fence}, expect_keep);
    force_fault_level   = -1;
    force_fault_s1_leaf = -1;
    force_fault_global  = -1;
    fault_region_cases++;
  endtask

  task automatic directed_fault_region();
    localparam int HOST_OWNER  = 2;  // V=0, Sv48, ASID 0x22
    localparam int GUEST_OWNER = 6;  // V=1, Sv48 in both stages, VMID 6, ASID 0x11
    int          owner;
    lookup_req_t fault;
    string       label;
    bit          stale_before;

    stale_before = random_stale;
    random_stale = 0;
    for (int virtualized = 0; virtualized < 2; virtualized++) begin
      owner = virtualized ? GUEST_OWNER : HOST_OWNER;
      for (int level = 0; level < 4; level++) begin
        if (!unmapped_load(owner, fault)) begin
          check(0, $sformatf("no unmapped page for the fault region cases (V=%0d)", virtualized));
          continue;
        end
        label = $sformatf("V=%0d fault at level %0d", virtualized, level);
        fault_region_case({label, ", address inside its region"}, fault, level_e'(level), 1, 0,
                          fault_fence(fault, 1, region_address(fault, level_e'(level), 1)), 0);
        fault_region_case({label, ", address outside its region"}, fault, level_e'(level), 1, 0,
                          fault_fence(fault, 1, region_address(fault, level_e'(level), 0)), 1);
        fault_region_case({label, ", own ASID"}, fault, level_e'(level), 1, 0, fault_fence(fault, 0, 0), 0);
        // no first-stage PTE decides it, so no address fence reaches it
        fault_region_case({label, ", no first-stage owner, address inside its region"}, fault, level_e'(level), 0,
                          0, fault_fence(fault, 1, region_address(fault, level_e'(level), 1)), 1);
        fault_region_case({label, ", no first-stage owner, own ASID"}, fault, level_e'(level), 0, 0,
                          fault_fence(fault, 0, 0), 0);
        // a global leaf, or a global pointer above, keeps it from ASID fences
        fault_region_case({label, ", global, own ASID"}, fault, level_e'(level), 1, 1,
                          fault_fence(fault, 0, 0), 1);
        fault_region_case({label, ", global, address inside its region and own ASID"}, fault,
                          level_e'(level), 1, 1,
                          fault_fence(fault, 1, region_address(fault, level_e'(level), 1)), 1);
      end
    end
    random_stale = stale_before;
  endtask

  // Several lookups wait on one faulting miss, and an address fence lands
  // while the fault is answered. A fence outside the fault's region leaves
  // the held fault answering, and one inside sends the miss again.
  task automatic directed_fault_drain();
    localparam int HOST_OWNER  = 2;
    localparam int GUEST_OWNER = 6;
    lookup_req_t fault;
    fence_t      fence;
    int unsigned misses;
    int unsigned answers;
    bit          stale_before;
    bit          in_region;
    level_e      level;

    stale_before = random_stale;
    random_stale = 0;
    for (int round = 0; round < 16; round++) begin
      in_region = round[0];
      level  = level_e'(round[2:1]);
      if (!unmapped_load(round[3] ? GUEST_OWNER : HOST_OWNER, fault)) begin
        check(0, "no unmapped page for the fault drain case");
        continue;
      end
      fence = fault_fence(fault, 1, region_address(fault, level, in_region));
      check(held_covered(fence, fault_entry(fault, level, 1, 0)) == in_region,
            $sformatf("fault drain round %0d: the model disagrees with the case", round));
      wait_idle(3000);
      flush_all();
      force_fault_level   = int'(level);
      fill_delay_min      = 30;
      fill_delay_max      = 30;
      queued_target       = -1;
      queued_fence        = fence;
      fence_on_fill       = 1;
      fence_on_fill_delay = round % 3;
      misses  = misses_seen;
      answers = answered_later;
      for (int count = 0; count < 6; count++) directed_queue.push_back(fault);
      wait_idle(1000);
      check(answered_later == answers + 6, $sformatf("fault drain round %0d: %0d of 6 lookups answered", round,
                                                     answered_later - answers));
      check(misses_seen == misses + (in_region ? 2 : 1),
            $sformatf("fault drain round %0d (level %0d, fence %s its region): %0d misses, expected %0d", round,
                      level, in_region ? "inside" : "outside", misses_seen - misses, in_region ? 2 : 1));
      force_fault_level = -1;
      fill_delay_min    = 2;
      fill_delay_max    = 30;
    end
    random_stale = stale_before;
  endtask

  // Frames with bits 43:38 set, answered by a fill and then by a hit, on
  // 4 KiB pages and superpages with and without virtualization
  task automatic directed_high_frames();
    localparam int OWNERS[3] = '{1, 6, 10};
    lookup_req_t request;
    int          index;
    int unsigned answers;
    int unsigned in_two;
    bit          stale_before;
    logic [PPN_W-1:0] frame;

    stale_before = random_stale;
    random_stale = 0;
    for (int round = 0; round < 14; round++) begin
      level_e level;
      int     owner;
      frame = (round < 12) ? (PPN_W'(1) << (VPN_W + round % 6)) | PPN_W'(round + 1) : '1;
      level = (round >= 6 && round != 12) ? LEVEL_2M : LEVEL_4K;
      owner = OWNERS[round % 3];
      index = add_directed_region(owner, 1'b0, level);
      if (index < 0 || !directed_load(owner, index, request)) begin
        check(0, $sformatf("high frame round %0d: no free page", round));
        continue;
      end
      regions[index].versions[0].content.ppn_base = frame & frame_mask(level);
      check(model_answer(request, index, 0).ppn[PPN_W-1:VPN_W] == frame[PPN_W-1:VPN_W],
            $sformatf("high frame round %0d: the model drops frame bits of %h", round, frame));
      wait_idle(3000);
      answers = high_frame_answers;
      issue(request, 1);
      wait_idle(500);
      in_two = answered_in_two;
      issue(request, 1);
      wait_idle(500);
      check(answered_in_two == in_two + 1 && high_frame_answers == answers + 2,
            $sformatf("high frame round %0d (frame %h, level %0d, context %0d): %0d of 2 answers matched, hit %0d",
                      round, frame, level, owner, high_frame_answers - answers, answered_in_two - in_two));
    end
    random_stale = stale_before;
  endtask

  // HELD-BACK LOOKUP CASES
  // A lookup that finds every MSHR busy is held back and repeated when one
  // frees, while the next lookup waits on the port. Each group of four
  // entries takes the access fields that it checks from a select of its own,
  // so the repeated lookup must be checked with its own fields in every group.
  localparam int NUM_FIELDS = 7;
  localparam int GROUPS     = (ENTRIES + 3) / 4;
  localparam int FIELD_ACCESS = 0;
  localparam int FIELD_PRIV   = 1;
  localparam int FIELD_SUM    = 2;
  localparam int FIELD_MXR    = 3;
  localparam int FIELD_VS_MXR = 4;
  localparam int FIELD_HLVX   = 5;
  localparam int FIELD_V      = 6;
  localparam int TARGET_SAME     = 0;
  localparam int TARGET_OTHER    = 1;
  localparam int TARGET_UNMAPPED = 2;

  typedef struct {
    bit               valid;
    int               region;
    logic [VPN_W-1:0] vpn;
    level_e           level;
  } mapped_t;

  mapped_t             entry_map[ENTRIES];  // translation in each L1 entry, from the installs seen
  mapped_t             install_next;        // translation of the last fill, which the next install writes
  int                  replay_owner[int];   // context of each region made for these cases
  bit                  replay_phase;
  bit                  replay_active;
  lookup_req_t         replay_request;
  int                  replay_region;
  bit                  replay_offered;      // a lookup with other access fields waited in every cycle so far
  bit [NUM_FIELDS-1:0] replay_decides;      // fields whose value on the port changes the model's answer
  int                  replay_target;
  logic [ENTRIES-1:0]  replay_match;        // entries that hold the held-back lookup's page
  logic [ENTRIES-1:0]  replay_match_at_park;
  lookup_req_t         accepted_before;
  bit                  accepted_before_valid;
  int unsigned         replay_parks;
  int unsigned         replay_with_other;
  int unsigned         replay_cached;
  int unsigned         replay_resident;
  int unsigned         replay_refetched;
  int unsigned         replay_skipped;
  int unsigned         replay_by_group[GROUPS];
  int unsigned         replay_resident_by_group[GROUPS];
  int unsigned         replay_by_field[NUM_FIELDS];
  int unsigned         replay_by_target[3];

  function automatic bit access_field(lookup_req_t request, int field);
    unique case (field)
      FIELD_ACCESS: return request.access == ACCESS_STORE || request.access == ACCESS_AMO;
      FIELD_PRIV:   return request.priv_s;
      FIELD_SUM:    return request.sum;
      FIELD_MXR:    return request.mxr;
      FIELD_VS_MXR: return request.vs_mxr;
      FIELD_HLVX:   return request.hlvx;
      default:      return request.ctx.v;
    endcase
  endfunction

  // The access type is compared whole, the other fields bit by bit.
  function automatic bit fields_differ(lookup_req_t first, lookup_req_t second);
    if (first.access != second.access) return 1;
    for (int field = FIELD_PRIV; field < NUM_FIELDS; field++) begin
      if (access_field(first, field) != access_field(second, field)) return 1;
    end
    return 0;
  endfunction

  function automatic lookup_req_t with_field(lookup_req_t request, lookup_req_t other, int field);
    unique case (field)
      FIELD_ACCESS: request.access = other.access;
      FIELD_PRIV:   request.priv_s = other.priv_s;
      FIELD_SUM:    request.sum    = other.sum;
      FIELD_MXR:    request.mxr    = other.mxr;
      FIELD_VS_MXR: request.vs_mxr = other.vs_mxr;
      FIELD_HLVX:   request.hlvx   = other.hlvx;
      default:      request.ctx.v  = other.ctx.v;
    endcase
    return request;
  endfunction

  function automatic lookup_req_t take_access(lookup_req_t request, lookup_req_t fields);
    request.access = fields.access;
    request.priv_s = fields.priv_s;
    request.sum    = fields.sum;
    request.mxr    = fields.mxr;
    request.vs_mxr = fields.vs_mxr;
    request.hlvx   = fields.hlvx;
    return request;
  endfunction

  // Fault of a lookup under a faultless translation with these permissions,
  // as model_answer gives it.
  function automatic fault_e perm_fault(lookup_req_t request, perm_t s1_perm, perm_t g_perm);
    if (request.ctx.s1_mode != MODE_BARE && !first_stage_allows(request, s1_perm)) return FAULT_PAGE;
    if (request.ctx.v && request.ctx.g_mode != MODE_BARE && !g_stage_allows(request, g_perm)) return FAULT_GUEST_PAGE;
    return FAULT_NONE;
  endfunction

  // Whether taking one field from the other lookup changes the answer.
  function automatic bit field_decides(lookup_req_t request, lookup_req_t other, int field, perm_t s1_perm,
                                       perm_t g_perm);
    lookup_req_t swapped;
    swapped = with_field(request, other, field);
    if (field == FIELD_ACCESS ? request.access == other.access :
        access_field(request, field) == access_field(other, field)) begin
      return 0;
    end
    return perm_fault(request, s1_perm, g_perm) != perm_fault(swapped, s1_perm, g_perm);
  endfunction

  function automatic lookup_req_t draw_access(lookup_req_t request);
    request.access   = access_e'($urandom % 4);
    request.priv_s   = chance(50);
    request.sum      = chance(50);
    request.mxr      = chance(40);
    request.vs_mxr   = chance(40);
    request.hlvx     = request.ctx.v && request.access == ACCESS_LOAD && chance(40);
    request.prefetch = 1'b0;
    return request;
  endfunction

  function automatic perm_t draw_perm(bit g_stage);
    perm_t       perm;
    int unsigned pick;
    pick = $urandom % 5;
    unique case (pick)
      0: perm = '{r: 1'b1, w: 1'b0, x: 1'b0, u: 1'b0};
      1: perm = '{r: 1'b0, w: 1'b0, x: 1'b1, u: 1'b0};
      2: perm = '{r: 1'b1, w: 1'b0, x: 1'b1, u: 1'b0};
      3: perm = '{r: 1'b1, w: 1'b1, x: 1'b0, u: 1'b0};
      default: perm = '{r: 1'b1, w: 1'b1, x: 1'b1, u: 1'b0};
    endcase
    perm.u = g_stage ? 1'b1 : chance(50);
    return perm;
  endfunction

  function automatic lookup_req_t page_lookup(int owner, logic [VPN_W-1:0] vpn);
    lookup_req_t request;
    request          = random_lookup(owner, -1);
    request.vaddr    = vaddr_of(contexts[owner], vpn, 12'($urandom));
    request.prefetch = 1'b0;
    return request;
  endfunction

  function automatic logic [VPN_W-1:0] page_in(logic [VPN_W-1:0] base, level_e level);
    return base | (VPN_W'({$urandom, $urandom}) & ~size_mask(level));
  endfunction

  function automatic bit g_paged_owner(int owner);
    return contexts[owner].v && contexts[owner].g_mode != MODE_BARE;
  endfunction

  // A context of the wanted virtualization mode for an unmapped page.
  function automatic int unmapped_owner(int want_v);
    if (want_v == 0) return 1 + random_below(3);
    if (want_v == 1) return 4 + random_below(3);
    return 1 + random_below(6);
  endfunction

  // A region of these cases that the L1 holds now, other than the given one,
  // of the wanted virtualization mode (-1 for either), or -1 if none.
  function automatic int cached_region(int except, int want_v);
    int found[$];
    foreach (entry_map[index]) begin
      if (entry_map[index].valid && entry_map[index].region != except &&
          replay_owner.exists(entry_map[index].region) &&
          (want_v < 0 || int'(regions[entry_map[index].region].v) == want_v)) begin
        found.push_back(entry_map[index].region);
      end
    end
    return (found.size() == 0) ? -1 : found[random_below(found.size())];
  endfunction

  // MONITOR OF HELD-BACK LOOKUPS
  // A lookup is held back one cycle after it is accepted and counts as
  // repeated when it answers or sends its miss. Every lookup offered on the
  // port from the hold to then must have other access fields. The entries
  // that the repeat matched are read one cycle before that end.
  function automatic void watch_offer();
    content_t content;
    if (!(lookup_valid && fields_differ(lookup, replay_request))) replay_offered = 0;
    if (replay_region < 0 || !lookup_valid) begin
      replay_decides = '0;
      return;
    end
    content = regions[replay_region].versions[regions[replay_region].versions.size() - 1].content;
    for (int field = 0; field < NUM_FIELDS; field++) begin
      if (content.fault != FAULT_NONE ||
          !field_decides(replay_request, lookup, field, content.s1_perm, content.g_perm)) begin
        replay_decides[field] = 1'b0;
      end
    end
  endfunction

  function automatic void finish_replay(bit by_miss);
    bit group_seen[GROUPS];
    bit resident;
    group_seen = '{default: 0};
    if (!replay_offered) return;
    replay_with_other++;
    replay_by_target[replay_target]++;
    if (by_miss) replay_refetched++;
    if (replay_match == '0) return;
    replay_cached++;
    resident = (replay_match & replay_match_at_park) != '0;
    if (resident) replay_resident++;
    for (int index = 0; index < ENTRIES; index++) begin
      if (replay_match[index]) group_seen[index / 4] = 1;
    end
    for (int group = 0; group < GROUPS; group++) begin
      if (group_seen[group]) begin
        replay_by_group[group]++;
        if (resident) replay_resident_by_group[group]++;
      end
    end
    for (int field = 0; field < NUM_FIELDS; field++) begin
      if (replay_decides[field]) replay_by_field[field]++;
    end
  endfunction

  function automatic logic [ENTRIES-1:0] entries_serving(int region, logic [VPN_W-1:0] vpn);
    logic [ENTRIES-1:0] serving;
    serving = '0;
    if (region < 0) return serving;
    foreach (entry_map[index]) begin
      if (entry_map[index].valid && entry_map[index].region == region &&
          ((entry_map[index].vpn ^ vpn) & size_mask(entry_map[index].level)) == '0) begin
        serving[index] = 1'b1;
      end
    end
    return serving;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (entry_map[index]) entry_map[index].valid = 0;
      install_next.valid    = 0;
      replay_active         = 0;
      accepted_before_valid = 0;
    end else begin
      // entry map
      foreach (entry_map[index]) begin
        if (!dut.u_array.valid_r[index]) entry_map[index].valid = 0;
      end
      if (dut.install_valid && !dut.install_drop && install_next.valid) begin
        entry_map[dut.u_array.victim] = install_next;
      end
      if (dut.install_valid) install_next.valid = 0;
      if (fill_valid) begin
        install_next.valid  = fill.result.fault == FAULT_NONE && fill_region >= 0;
        install_next.region = fill_region;
        install_next.level  = fill.result.xlate.level;
        install_next.vpn    = fill_miss.vpn & size_mask(fill.result.xlate.level);
      end

      // end of a hold
      if (replay_active) begin
        watch_offer();
        if (answer_valid && answer.tag == replay_request.tag) begin
          finish_replay(0);
          replay_active = 0;
        end else if (miss_valid && miss.vpn == vpn_of(replay_request.vaddr) &&
                     miss.ctx == ctx_normalize(replay_request.ctx)) begin
          finish_replay(1);
          replay_active = 0;
        end
      end

      // start of a hold
      if (replay_phase && dut.s1_park) begin
        replay_parks++;
        if (!replay_active && accepted_before_valid) begin
          replay_active  = 1;
          replay_request = accepted_before;
          replay_region  = find_region(accepted_before.ctx, vpn_of(accepted_before.vaddr));
          replay_offered = 1;
          replay_decides = '1;
          replay_target  = TARGET_UNMAPPED;
          if (lookup_valid) begin
            int offered_region;
            offered_region = find_region(lookup.ctx, vpn_of(lookup.vaddr));
            if (offered_region >= 0) replay_target = (offered_region == replay_region) ? TARGET_SAME : TARGET_OTHER;
          end
          replay_match_at_park = entries_serving(replay_region, vpn_of(replay_request.vaddr));
          watch_offer();
        end
      end

      accepted_before_valid = lookup_valid && lookup_ready;
      accepted_before       = lookup;
      replay_match = replay_active ? entries_serving(replay_region, vpn_of(replay_request.vaddr)) : '0;
    end
  end

  // Fills every MSHR with misses that answer 24 cycles later, the first with
  // the given lookup if there is one and the rest with unmapped pages, then
  // queues the lookup to be held back and offers another three times.
  task automatic hold_behind_misses(string kind, int round, bit with_first, lookup_req_t first,
                                    lookup_req_t held, lookup_req_t offered);
    lookup_req_t blocker;
    int unsigned misses;
    int          waited;

    wait_idle(3000);
    fill_delay_min = 24;
    fill_delay_max = 24;
    misses = misses_seen;
    if (with_first) directed_queue.push_back(first);
    for (int count = int'(with_first); count < MSHRS; count++) begin
      void'(unmapped_load(2, blocker));
      directed_queue.push_back(blocker);
    end
    waited = 0;
    while (misses_seen < misses + MSHRS && waited < 200) begin
      step(1);
      waited++;
    end
    check(misses_seen == misses + MSHRS,
          $sformatf("held-back %s round %0d: %0d of %0d MSHRs filled", kind, round, misses_seen - misses, MSHRS));
    directed_queue.push_back(held);
    repeat (3) directed_queue.push_back(offered);
    wait_idle(1000);
    fill_delay_min = 2;
    fill_delay_max = 30;
  endtask

  // Fills every MSHR, the first with a page of a new 2 MiB region, then
  // offers another page of that region, which is held back. The fill of the
  // first page installs the superpage, and the repeat hits it while the port
  // offers a lookup with other access fields. After the flush the installs
  // fill the array and then replace its entries, and the monitor counts the
  // groups that the repeats reach.
  task automatic replay_install_round(int round);
    int               focus;
    int               owner;
    int               other_owner;
    int               other_region;
    int               target;
    int               index;
    bit               found;
    perm_t            s1_perm;
    perm_t            g_perm;
    lookup_req_t      held;
    lookup_req_t      offered;
    lookup_req_t      first;
    lookup_req_t      blocker;
    logic [VPN_W-1:0] base;
    logic [VPN_W-1:0] first_vpn;
    logic [VPN_W-1:0] held_vpn;

    // three installs in four are G-stage pages, so that every group holds
    // some for the resident rounds
    focus = round % NUM_FIELDS;
    found = 0;
    for (int attempt = 0; attempt < 4000 && !found; attempt++) begin
      if (focus == FIELD_VS_MXR || focus == FIELD_HLVX || focus == FIELD_V || round % 4 != 3) begin
        owner = 4 + random_below(3);
      end else begin
        owner = (attempt % 4 == 3) ? 10 : 1 + random_below(3);
      end
      target       = random_below(3);
      other_region = -1;
      if (target == TARGET_SAME && focus == FIELD_V) target = TARGET_OTHER;
      if (target == TARGET_OTHER) begin
        other_region = cached_region(-1, (focus == FIELD_V) ? int'(!contexts[owner].v) : -1);
        if (other_region < 0) target = TARGET_UNMAPPED;
      end
      if (target == TARGET_SAME) other_owner = owner;
      else if (target == TARGET_OTHER) other_owner = replay_owner[other_region];
      else other_owner = unmapped_owner((focus == FIELD_V) ? int'(!contexts[owner].v) : -1);

      s1_perm     = draw_perm(0);
      g_perm      = draw_perm(1);
      held        = '0;
      held.ctx    = contexts[owner];
      held        = draw_access(held);
      offered     = '0;
      offered.ctx = contexts[other_owner];
      offered     = draw_access(offered);
      found = fields_differ(held, offered) && field_decides(held, offered, focus, s1_perm, g_perm);
    end
    if (!found) begin
      check(0, $sformatf("held-back install round %0d: no lookups where the %0d field decides", round, focus));
      return;
    end

    index = add_directed_region(owner, 1'b0, LEVEL_2M);
    if (index < 0) begin
      check(0, $sformatf("held-back install round %0d: no free 2 MiB region", round));
      return;
    end
    regions[index].versions[0].content.s1_perm = s1_perm;
    regions[index].versions[0].content.g_perm  = g_perm;
    replay_owner[index] = owner;
    base      = regions[index].vpn_base;
    first_vpn = page_in(base, LEVEL_2M);
    held_vpn  = page_in(base, LEVEL_2M);
    if (held_vpn == first_vpn) held_vpn[0] = ~held_vpn[0];
    first = draw_access(page_lookup(owner, first_vpn));
    held  = take_access(page_lookup(owner, held_vpn), held);
    if (target == TARGET_SAME) begin
      offered = take_access(page_lookup(owner, chance(30) ? held_vpn : page_in(base, LEVEL_2M)), offered);
    end else if (target == TARGET_OTHER) begin
      offered = take_access(page_lookup(other_owner, page_in(regions[other_region].vpn_base,
                                                              regions[other_region].level)), offered);
    end else begin
      void'(unmapped_load(other_owner, blocker));
      offered = take_access(blocker, offered);
    end

    hold_behind_misses("install", round, 1'b1, first, held, offered);
  endtask

  // Fills every MSHR with unmapped pages, whose faults install nothing, then
  // looks up a resident G-stage page of the given group with an access that
  // the G stage denies. The lookup is held back, and its repeat checks the
  // entry again and refetches while the port offers other access fields.
  task automatic replay_resident_round(int group, int round);
    int               focus;
    int               candidates[$];
    int               entry;
    int               region;
    int               owner;
    int               other_owner;
    int               other_region;
    int               target;
    bit               found;
    content_t         content;
    lookup_req_t      held;
    lookup_req_t      offered;
    lookup_req_t      blocker;

    foreach (entry_map[index]) begin
      if (index / 4 == group && entry_map[index].valid && replay_owner.exists(entry_map[index].region) &&
          g_paged_owner(replay_owner[entry_map[index].region])) begin
        candidates.push_back(index);
      end
    end
    candidates.shuffle();

    focus = round % NUM_FIELDS;
    found = 0;
    for (int pass = 0; pass < 2 && !found; pass++) begin
      foreach (candidates[pick]) begin
        entry   = candidates[pick];
        region  = entry_map[entry].region;
        owner   = replay_owner[region];
        content = regions[region].versions[regions[region].versions.size() - 1].content;
        for (int attempt = 0; attempt < 2000 && !found; attempt++) begin
          target       = random_below(3);
          other_region = -1;
          if (target == TARGET_SAME && focus == FIELD_V) target = TARGET_OTHER;
          if (target == TARGET_OTHER) begin
            other_region = cached_region(region, (focus == FIELD_V) ? 0 : -1);
            if (other_region < 0) target = TARGET_UNMAPPED;
          end
          if (target == TARGET_SAME) other_owner = owner;
          else if (target == TARGET_OTHER) other_owner = replay_owner[other_region];
          else other_owner = unmapped_owner((focus == FIELD_V) ? 0 : -1);
          held        = '0;
          held.ctx    = contexts[owner];
          held        = draw_access(held);
          offered     = '0;
          offered.ctx = contexts[other_owner];
          offered     = draw_access(offered);
          // the second pass takes any field that decides
          found = perm_fault(held, content.s1_perm, content.g_perm) == FAULT_GUEST_PAGE &&
                  fields_differ(held, offered);
          if (found && pass == 0) begin
            found = field_decides(held, offered, focus, content.s1_perm, content.g_perm);
          end else if (found) begin
            found = 0;
            for (int field = 0; field < NUM_FIELDS; field++) begin
              if (field_decides(held, offered, field, content.s1_perm, content.g_perm)) found = 1;
            end
          end
        end
        if (found) break;
      end
    end
    if (!found) begin
      replay_skipped++;
      $display("tb_l1_tlb: held-back resident round %0d: group %0d holds no G-stage page to deny, skipped",
               round, group);
      return;
    end

    held = take_access(page_lookup(owner, page_in(entry_map[entry].vpn, entry_map[entry].level)), held);
    if (target == TARGET_SAME) begin
      offered = take_access(page_lookup(owner, chance(30) ? vpn_of(held.vaddr) :
                                               page_in(entry_map[entry].vpn, entry_map[entry].level)), offered);
    end else if (target == TARGET_OTHER) begin
      offered = take_access(page_lookup(other_owner, page_in(regions[other_region].vpn_base,
                                                              regions[other_region].level)), offered);
    end else begin
      void'(unmapped_load(other_owner, blocker));
      offered = take_access(blocker, offered);
    end

    hold_behind_misses("resident", round, 1'b0, '0, held, offered);
  endtask

  task automatic directed_replay();
    string names[NUM_FIELDS];
    string line;
    bit    stale_before;
    names = '{"access type", "priv", "sum", "mxr", "vs_mxr", "hlvx", "V"};

    // a stale fill is dropped and sent again, which would move the installs
    stale_before = random_stale;
    random_stale = 0;
    replay_parks      = 0;
    replay_with_other = 0;
    replay_cached     = 0;
    replay_resident   = 0;
    replay_refetched  = 0;
    replay_skipped    = 0;
    replay_by_group          = '{default: 0};
    replay_resident_by_group = '{default: 0};
    replay_by_field          = '{default: 0};
    replay_by_target         = '{default: 0};
    wait_idle(3000);
    flush_all();
    replay_phase = 1;
    for (int round = 0; round < ENTRIES + ENTRIES / 2; round++) replay_install_round(round);
    for (int round = 0; round < 2 * GROUPS; round++) replay_resident_round(round % GROUPS, round);
    wait_idle(3000);
    replay_phase = 0;
    random_stale = stale_before;

    check(replay_with_other != 0, "no held-back lookup was repeated while the port offered other access fields");
    for (int group = 0; group < GROUPS; group++) begin
      check(replay_by_group[group] != 0,
            $sformatf("no held-back lookup repeated on an entry of group %0d", group));
    end
    for (int field = 0; field < NUM_FIELDS; field++) begin
      check(replay_by_field[field] != 0,
            $sformatf("no repeated lookup on a cached entry where the %s field on the port would change the answer",
                      names[field]));
    end

    $display("tb_l1_tlb: held back: %0d holds, %0d repeated while the port offered other access fields (port lookup to the same region %0d, another region %0d, an unmapped page %0d), %0d of them refetched",
             replay_parks, replay_with_other, replay_by_target[TARGET_SAME], replay_by_target[TARGET_OTHER],
             replay_by_target[TARGET_UNMAPPED], replay_refetched);
    $display("tb_l1_tlb: held back: %0d repeats checked a cached entry, %0d of them resident since the hold, %0d resident rounds skipped",
             replay_cached, replay_resident, replay_skipped);
    line = "";
    for (int group = 0; group < GROUPS; group++) begin
      line = {line, $sformatf(" %0d/%0d", replay_by_group[group], replay_resident_by_group[group])};
    end
    $display("tb_l1_tlb: held back: repeats on a cached entry by group of four (all/resident):%s", line);
    line = "";
    for (int field = 0; field < NUM_FIELDS; field++) begin
      line = {line, $sformatf(" %s %0d", names[field], replay_by_field[field])};
    end
    $display("tb_l1_tlb: held back: repeats on a cached entry where the port's field would change the answer:%s", line);
  endtask

  // MAIN
  initial begin
    int unsigned random_cycles;
    passed            = 0;
    failed            = 0;
    cycle             = 0;
    last_answer_cycle = -1;
    epoch             = '0;
    credits_out       = 0;
    lookup_held       = 0;
    lookup_rate       = 0;
    fence_queued      = 0;
    fence_on_fill     = 0;
    fill_delay_min    = 2;
    fill_delay_max    = 30;
    force_from_walk   = -1;
    force_stale       = 0;
    force_snapshot    = 0;
    force_fault_level = -1;
    force_fault_s1_leaf = -1;
    force_fault_global = -1;
    exact_latency     = 0;
    random_stale      = 0;
    inv_pending       = 0;
    inv_region        = -1;
    inv_rate_on       = 0;
    in_reset          = 1;
    after_reset       = 0;
    history_cases     = 0;
    fault_region_cases = 0;
    fill_region       = -1;
    fill_version      = 0;
    replay_phase      = 0;
    held_reset();
    lookup_valid      = 1'b0;
    lookup            = '0;
    miss_credit       = 1'b0;
    fill_valid        = 1'b0;
    fill              = '0;
    inv_valid         = 1'b0;
    inv               = '0;
    rst_n             = 1'b0;
    random_cycles     = 100000;
    if ($value$plusargs("cycles=%d", random_cycles)) begin
      $display("tb_l1_tlb: %0d random cycles", random_cycles);
    end

    build_contexts();
    build_regions();
    $display("tb_l1_tlb: %0d regions", regions.size());

    repeat (4) @(negedge clk);
    rst_n       = 1'b1;
    in_reset    = 0;
    after_reset = 1;
    drive_inputs();

    directed_latency();
    directed_coalesce();
    directed_refetch();
    directed_superpage();
    directed_hit_under_miss(0);
    directed_hit_under_miss(1);
    directed_fence_race();
    directed_drain_fence();
    directed_full_drop();
    directed_pressure();

    // random traffic with invalidations and resets
    inv_rate_on  = 1;
    random_stale = 1;
    for (int block = 0; block < 10; block++) begin
      lookup_rate = 10 + random_below(80);
      fill_delay_max = 4 + random_below(60);
      step(random_cycles / 10);
      if (block == 3 || block == 6) begin
        apply_reset(1 + random_below(4));
      end
    end
    inv_rate_on = 0;
    lookup_rate = 0;
    wait_idle(5000);
    // reset right after a lookup is accepted, then a lookup in the first cycle after it
    step(1);
    lookup_rate = 100;
    step(20);
    apply_reset(1);
    lookup_rate = 0;
    wait_idle(1000);
    check(high_frame_answers != 0, "random traffic matched no answer with frame bits 43:38");

    // after the random traffic, so that it draws nothing that the cases above use
    directed_asid_fence();
    directed_history();
    directed_fault_region();
    directed_fault_drain();
    directed_high_frames();
    directed_replay();

    $display("tb_l1_tlb: %0d misses, %0d refetches, %0d stale fills, %0d invalidations, %0d resets",
             misses_seen, refetches_seen, stale_fills, invs_done, resets_done);
    $display("tb_l1_tlb: %0d answers in two cycles (%0d local), %0d later, %0d old versions",
             answered_in_two, answered_local, answered_later, answered_old);
    $display("tb_l1_tlb: %0d matched answers with frame bits 43:38", high_frame_answers);
    $display("tb_l1_tlb: events: %0d hits, %0d parked, %0d cached refetches, %0d fill refetches, %0d filtered hits, %0d invalidations during fill answers, %0d same-size replacements",
             count_hit, count_park, count_cached_refetch, count_fill_refetch, count_filtered_hit,
             count_inv_in_drain, count_replaced);
    $display("tb_l1_tlb: %0d epoch history cases, %0d of them on fault regions", history_cases,
             fault_region_cases);
    $display("tb_l1_tlb: content model: %0d fills kept, %0d dropped, %0d entries removed by broadcasts, %0d hits checked",
             held_fills, held_drops, held_removed, held_hits);
    $display("l1_tlb: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
