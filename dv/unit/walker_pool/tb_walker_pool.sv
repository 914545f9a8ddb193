// Unit testbench of the walker pool against the reference walk model.
module tb_walker_pool
  import hs_pkg::*;
  import tb_walk_model_pkg::*;
#(
  parameter int WALKERS = hs_pkg::NUM_WALKERS
);

  localparam int ENTRIES = 1 << TRACKER_W;
  localparam int CYCLE_LIMIT = 600000;
  localparam int STALL_LIMIT = 20000;
  localparam int STARVE_BOUND = 3000;
  localparam int NOW = 32'h7fff_ffff;  // model snapshot of the current memory
  localparam int IMPLICIT_CONTEXT = 15;  // takes faults in the G-stage mappings of its tables

  // DUT
  logic       clk;
  logic       rst_n;
  logic       walk_req_valid;
  logic       walk_req_ready;
  walk_req_t  walk_req;
  logic       walk_done_valid;
  walk_done_t walk_done;
  logic       rd_valid;
  logic       rd_ready;
  rd_req_t    rd;
  logic       beat_valid;
  rd_beat_t   beat;
  logic       inv_valid;
  inv_t       inv;
  logic       inv_ack;

  hs_walker_pool #(
    .NUM_WALKERS(WALKERS)
  ) dut (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_walk_req_valid (walk_req_valid),
    .o_walk_req_ready (walk_req_ready),
    .i_walk_req       (walk_req),
    .o_walk_done_valid(walk_done_valid),
    .o_walk_done      (walk_done),
    .o_rd_valid       (rd_valid),
    .i_rd_ready       (rd_ready),
    .o_rd             (rd),
    .i_beat_valid     (beat_valid),
    .i_beat           (beat),
    .i_inv_valid      (inv_valid),
    .i_inv            (inv),
    .o_inv_ack        (inv_ack)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // CHECKS
  int passed;
  int failed;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endfunction

  // WORLD
  page_memory memory;
  walk_model  model;
  ctx_t       contexts[$];
  bit [55:0]  host_table_next;
  bit [55:0]  guest_table_next[int];

  typedef struct {
    int        ctx_index;
    bit [37:0] vpn;
  } target_t;

  target_t    targets[$];
  target_t    starve_targets[$];
  int         line_contexts[$];
  int         g_contexts[$];
  bit [63:0]  leaf_pool[int][int][$];  // valid first-stage leaves by context and level

  function automatic bit [63:0] random64();
    return {$urandom, $urandom};
  endfunction

  function automatic int s1_levels(ctx_t ctx);
    return (ctx.s1_mode == MODE_SV48) ? 4 : 3;
  endfunction

  function automatic int g_levels(ctx_t ctx);
    return (ctx.g_mode == MODE_SV48) ? 4 : 3;
  endfunction

  function automatic int g_width(ctx_t ctx);
    if (!ctx.v || ctx.g_mode == MODE_BARE) return 56;
    return (ctx.g_mode == MODE_SV39) ? 41 : 50;
  endfunction

  function automatic bit [55:0] alloc_host_table(int pages);
    bit [55:0] size = 56'(pages) * 4096;
    bit [55:0] base = ((host_table_next + size - 1) / size) * size;
    host_table_next = base + size;
    return base;
  endfunction

  function automatic bit [55:0] alloc_guest_table(ctx_t ctx);
    bit [55:0] base;
    if (!guest_table_next.exists(int'(ctx.vmid))) begin
      guest_table_next[int'(ctx.vmid)] = 56'h0000_8000_0000;
    end
    base = guest_table_next[int'(ctx.vmid)];
    guest_table_next[int'(ctx.vmid)] = base + 4096;
    return base;
  endfunction

  // A frame of the given level below 2**width bytes, bits below the level zero.
  function automatic bit [43:0] random_frame(int level, int width, bit high);
    bit [43:0] page = 44'(random64()) & ((44'd1 << (width - 12)) - 1);
    if (high) page[width-14] = 1'b1;
    return (page >> (9 * level)) << (9 * level);
  endfunction

  function automatic bit [63:0] make_pointer(bit [55:0] table_addr, bit g_stage);
    bit [63:0] pte = '0;
    pte[0]     = 1'b1;
    pte[5]     = !g_stage && ($urandom_range(0, 9) == 0);
    pte[53:10] = table_addr[55:12];
    return pte;
  endfunction

  function automatic bit [63:0] make_leaf(bit [43:0] frame, bit g_stage);
    bit [63:0] pte = '0;
    bit [2:0]  rwx;
    unique case ($urandom_range(0, 4))
      0: rwx = 3'b001;
      1: rwx = 3'b011;
      2: rwx = 3'b100;
      3: rwx = 3'b101;
      default: rwx = 3'b111;
    endcase
    pte[0]     = 1'b1;
    pte[1]     = rwx[0];
    pte[2]     = rwx[1];
    pte[3]     = rwx[2];
    pte[4]     = g_stage ? 1'b1 : 1'($urandom_range(0, 1));
    pte[5]     = !g_stage && ($urandom_range(0, 9) == 0);
    pte[6]     = 1'b1;
    pte[7]     = ($urandom_range(0, 9) < 7);
    pte[53:10] = frame;
    return pte;
  endfunction

  function automatic bit is_pointer(bit [63:0] pte);
    return pte[0] && !pte[1] && !pte[2] && !pte[3];
  endfunction

  // Host address of a G-stage mapped guest physical address, mapping it first when needed.
  function automatic bit [55:0] g_backing(int c, bit [55:0] gpa);
    ctx_t   ctx = contexts[c];
    g_out_t g;
    if (!ctx.v || ctx.g_mode == MODE_BARE) return gpa;
    // Backing only asks for a mapping, so read permission is not required here.
    model.seq = NOW;
    g = model.g_translate(ctx, gpa, 1'b1);
    if (g.fault == FAULT_NONE) return g.pa;
    begin
      int level = $urandom_range(0, g_levels(ctx) - 1);
      map_page(c, 1'b1, gpa[55:12], level, make_leaf(random_frame(level, 56, 1'b1), 1'b1));
    end
    g = model.g_translate(ctx, gpa, 1'b1);
    if (g.fault != FAULT_NONE) begin
      foreach (model.trace[n]) $display("load %0d level %0d pa %h pte %h", n, model.trace[n].level, model.trace[n].pa, model.trace[n].pte);
      $fatal(1, "could not map guest physical %h: %0d", gpa, g.fault);
    end
    return g.pa;
  endfunction

  // Places a leaf of the given level for a page unless the path already holds one.
  function automatic void map_page(int c, bit g_stage, bit [43:0] page, int level,
                                   bit [63:0] leaf);
    ctx_t      ctx = contexts[c];
    int        levels = g_stage ? g_levels(ctx) : s1_levels(ctx);
    bit [55:0] a = g_stage ? {ctx.g_root[43:2], 2'b00, 12'h000} : {ctx.s1_root, 12'h000};
    bit        host_tables = g_stage || !ctx.v || ctx.g_mode == MODE_BARE;
    for (int i = levels - 1; i >= 0; i--) begin
      bit [10:0] index = (g_stage && i == levels - 1) ? 11'((page >> (9 * i)) & 44'h7ff)
                                                       : 11'((page >> (9 * i)) & 44'h1ff);
      bit [55:0] pte_addr = a + 56'(index) * 8;
      bit [55:0] hpa = host_tables ? pte_addr : g_backing(c, pte_addr);
      bit [63:0] pte = memory.read(hpa);
      // an existing pointer pushes the leaf one level down
      if (pte == 0 && i <= level) begin
        memory.write(hpa, leaf);
        return;
      end
      if (pte == 0) begin
        bit [55:0] table_addr = host_tables ? alloc_host_table(1) : alloc_guest_table(ctx);
        memory.write(hpa, make_pointer(table_addr, g_stage));
        a = table_addr;
      end else if (is_pointer(pte)) begin
        a = {pte[53:10], 12'h000};
      end else begin
        return;
      end
    end
  endfunction

  function automatic int add_context(bit v, mode_e s1_mode, mode_e g_mode, int share_g);
    ctx_t ctx = '0;
    ctx.v       = v;
    ctx.s1_mode = s1_mode;
    ctx.asid    = ASID_W'($urandom);
    ctx.g_mode  = v ? g_mode : MODE_BARE;
    if (share_g >= 0) begin
      ctx.vmid   = contexts[share_g].vmid;
      ctx.g_root = contexts[share_g].g_root;
    end else if (v) begin
      ctx.vmid = VMID_W'(contexts.size() * 97 + 5);
      if (g_mode != MODE_BARE) ctx.g_root = alloc_host_table(4) >> 12;
    end
    if (s1_mode != MODE_BARE) begin
      ctx.s1_root = (v && g_mode != MODE_BARE) ? alloc_guest_table(ctx) >> 12
                                               : alloc_host_table(1) >> 12;
    end
    contexts.push_back(ctx);
    return contexts.size() - 1;
  endfunction

  function automatic bit [37:0] random_vpn(ctx_t ctx);
    bit [37:0] vpn = 38'(random64());
    if (ctx.s1_mode == MODE_SV39) vpn[37:27] = {11{vpn[26]}};
    if (ctx.s1_mode == MODE_SV48) vpn[37:36] = {2{vpn[35]}};
    if (ctx.v && ctx.s1_mode == MODE_BARE) vpn = 38'(random_frame(0, g_width(ctx), 1'b0));
    return vpn;
  endfunction

  function automatic void make_target(int c, bit [37:0] vpn, output target_t target);
    ctx_t         ctx = contexts[c];
    int           s1_level = 0;
    int           g_level = 0;
    walk_result_t r;
    if (ctx.s1_mode != MODE_BARE) s1_level = $urandom_range(0, s1_levels(ctx) - 1);
    if (ctx.v && ctx.g_mode != MODE_BARE) g_level = $urandom_range(0, g_levels(ctx) - 1);
    // favour a guest superpage over smaller host pages
    if (ctx.v && ctx.s1_mode != MODE_BARE && ctx.g_mode != MODE_BARE) begin
      unique case ($urandom_range(0, 5))
        0: begin
          s1_level = 1;
          g_level  = 0;
        end
        1: begin
          s1_level = 2;
          g_level  = 1;
        end
        default: ;
      endcase
    end
    if (ctx.s1_mode != MODE_BARE) begin
      bit [63:0] leaf = make_leaf(random_frame(s1_level, ctx.v ? g_width(ctx) : 56, !ctx.v),
                                  1'b0);
      map_page(c, 1'b0, 44'(vpn), s1_level, leaf);
      if (leaf_pool.exists(c) && leaf_pool[c].exists(s1_level)) begin
        leaf_pool[c][s1_level].push_back(leaf);
      end else begin
        leaf_pool[c][s1_level] = {leaf};
      end
    end
    if (ctx.v && ctx.g_mode != MODE_BARE) begin
      r = model.walk(ctx, vpn, NOW);
      if (r.fault == FAULT_GUEST_PAGE && !r.implicit) begin
        map_page(c, 1'b1, r.gpa[55:12], g_level,
                 make_leaf(random_frame(g_level, 56, 1'b1), 1'b1));
      end
    end
    target.ctx_index = c;
    target.vpn     = vpn;
  endfunction

  // FAULT INJECTION
  int injected[string];

  function automatic void note_injection(string kind);
    if (injected.exists(kind)) injected[kind]++;
    else injected[kind] = 1;
  endfunction

  function automatic bit suits(int kind, load_t load, ctx_t ctx);
    unique case (kind)
      3: return is_pointer(load.pte);
      4: return !is_pointer(load.pte) && load.level == 0;
      5: return !is_pointer(load.pte) && load.level > 0;
      6, 7: return !is_pointer(load.pte);
      8: return load.g_stage && !is_pointer(load.pte);
      10: return !load.g_stage && ctx.v && ctx.g_mode != MODE_BARE;
      default: return 1'b1;
    endcase
  endfunction

  function automatic void inject(target_t target);
    ctx_t         ctx = contexts[target.ctx_index];
    walk_result_t r;
    load_t        loads[$];
    load_t        pick;
    bit [63:0]    pte;
    int           kind;
    r     = model.walk(ctx, target.vpn, NOW);
    loads = model.trace;
    // Faults high in the tables would end every walk of a context, so they
    // land on the last levels only. A fault in the G-stage mapping of a table
    // page ends most walks of its VMID, so only the context kept for that
    // gets them.
    begin
      load_t low[$];
      foreach (loads[n]) begin
        if ((loads[n].level <= 1) && (!loads[n].g_stage || loads[n].final_gpa
                                      || target.ctx_index == IMPLICIT_CONTEXT)) begin
          low.push_back(loads[n]);
        end
      end
      loads = low;
    end
    kind = $urandom_range(0, 11);
    begin
      load_t fit[$];
      load_t staged[$];
      bit    want_g = 1'($urandom_range(0, 1));
      foreach (loads[n]) if (suits(kind, loads[n], ctx)) fit.push_back(loads[n]);
      foreach (fit[n]) if (fit[n].g_stage == want_g) staged.push_back(fit[n]);
      loads = (staged.size() > 0) ? staged : fit;
    end
    if (loads.size() == 0) return;
    pick = loads[$urandom_range(0, loads.size() - 1)];
    pte  = pick.pte;
    unique case (kind)
      0: begin
        pte[0] = 1'b0;
        note_injection(pick.g_stage ? "G invalid" : "S1 invalid");
      end
      1: begin
        pte[2:1] = 2'b10;
        note_injection(pick.g_stage ? "G R0W1" : "S1 R0W1");
      end
      2: begin
        pte[54+$urandom_range(0, 9)] = 1'b1;
        note_injection(pick.g_stage ? "G reserved bit" : "S1 reserved bit");
      end
      3: begin
        unique case ($urandom_range(0, 2))
          0: pte[7] = 1'b1;
          1: pte[6] = 1'b1;
          default: pte[4] = 1'b1;
        endcase
        note_injection(pick.g_stage ? "G pointer D/A/U" : "S1 pointer D/A/U");
      end
      4: begin
        // point at a live table, so that walking on past level 0 shows
        pte[3:1]   = 3'b000;
        pte[7:6]   = 2'b00;
        pte[4]     = 1'b0;
        pte[53:10] = pick.g_stage ? ctx.g_root : ctx.s1_root;
        note_injection(pick.g_stage ? "G pointer at level 0" : "S1 pointer at level 0");
      end
      5: begin
        pte[10+$urandom_range(0, 9*pick.level-1)] = 1'b1;
        note_injection(pick.g_stage ? "G misaligned" : "S1 misaligned");
      end
      6: begin
        pte[6] = 1'b0;
        note_injection(pick.g_stage ? "G clear A" : "S1 clear A");
      end
      7: begin
        pte[7] = 1'b0;
        pte[2:1] = 2'b11;
        note_injection(pick.g_stage ? "G clear D" : "S1 clear D");
      end
      8: begin
        pte[4] = 1'b0;
        note_injection("G leaf without U");
      end
      9: begin
        memory.set_error(pick.pa);
        note_injection(pick.g_stage ? (pick.final_gpa ? "G final read error" : "G implicit read error")
                                    : "S1 read error");
        return;
      end
      10: begin
        // a guest physical address above the G-stage width
        // half of them set exactly the first bit above the width
        pte[10+g_width(ctx)-12+(($urandom_range(0, 1) == 0) ? 0 : $urandom_range(0, 55-g_width(ctx)))] = 1'b1;
        note_injection(is_pointer(pte) ? "S1 pointer out of G range" : "S1 leaf out of G range");
      end
      default: begin
        pte[5] = 1'b1;
        note_injection("global bit");
      end
    endcase
    memory.write(pick.pa, pte);
  endfunction

  // BUILD
  function automatic void build_world();
    int        c;
    int        count;
    target_t   target;
    bit [37:0] vpn;
    host_table_next = 56'h0000_1000_0000;
    void'(add_context(1'b0, MODE_BARE, MODE_BARE, -1));
    void'(add_context(1'b0, MODE_SV39, MODE_BARE, -1));
    void'(add_context(1'b0, MODE_SV48, MODE_BARE, -1));
    void'(add_context(1'b1, MODE_BARE, MODE_BARE, -1));
    void'(add_context(1'b1, MODE_BARE, MODE_SV39, -1));
    void'(add_context(1'b1, MODE_BARE, MODE_SV48, -1));
    void'(add_context(1'b1, MODE_SV39, MODE_BARE, -1));
    void'(add_context(1'b1, MODE_SV48, MODE_BARE, -1));
    void'(add_context(1'b1, MODE_SV39, MODE_SV39, -1));
    void'(add_context(1'b1, MODE_SV39, MODE_SV48, -1));
    void'(add_context(1'b1, MODE_SV48, MODE_SV39, -1));
    c = add_context(1'b1, MODE_SV48, MODE_SV48, -1);
    void'(add_context(1'b1, MODE_SV39, MODE_SV48, c));
    c = add_context(1'b1, MODE_SV48, MODE_SV48, c);
    // vsatp pointing above the G-stage width
    contexts[c].s1_root = 44'd1 << 39;
    void'(add_context(1'b0, MODE_SV39, MODE_BARE, -1));
    void'(add_context(1'b1, MODE_SV48, MODE_SV39, -1));

    for (c = 0; c < contexts.size(); c++) begin
      count = (contexts[c].s1_mode == MODE_BARE && contexts[c].g_mode == MODE_BARE) ? 8 : 48;
      if (c == 13) count = 4;
      for (int n = 0; n < count; n++) begin
        vpn = random_vpn(contexts[c]);
        // a Bare VS stage over Sv39x4 sometimes names a page above the G-stage width
        if (c == 4 && n % 6 == 0) vpn[29+$urandom_range(0, 8)] = 1'b1;
        if (c == 13) begin
          target.ctx_index = c;
          target.vpn     = vpn;
        end else begin
          make_target(c, vpn, target);
        end
        targets.push_back(target);
      end
    end

    // walks for the starvation phase keep the top VPN bit clear
    for (int n = 0; n < 48; n++) begin
      c   = (n % 2 == 0) ? 2 : 11;
      vpn = random_vpn(contexts[c]);
      vpn[37:35] = 3'b000;
      make_target(c, vpn, target);
      starve_targets.push_back(target);
    end

    // contexts of the directed walk cache cases; the G-stage one maps its
    // table pool with 4 KiB G-stage pages so a table can move alone
    line_contexts = {add_context(1'b0, MODE_SV48, MODE_BARE, -1),
                     add_context(1'b0, MODE_SV39, MODE_BARE, -1),
                     add_context(1'b1, MODE_SV48, MODE_SV48, -1),
                     add_context(1'b1, MODE_SV39, MODE_BARE, -1)};
    g_contexts = {add_context(1'b1, MODE_SV48, MODE_SV48, -1),
                  add_context(1'b1, MODE_SV39, MODE_SV39, -1)};
    // the line cases must reach their lines, so a guest line context's table
    // pool is readable at the G stage too
    foreach (line_contexts[n]) begin
      if (contexts[line_contexts[n]].v && contexts[line_contexts[n]].g_mode != MODE_BARE) begin
        for (int page = 0; page < 16; page++) begin
          map_page(line_contexts[n], 1'b1, 44'h8_0000 + 44'(page), 0,
                   make_leaf(random_frame(0, 56, 1'b1), 1'b1) | 64'h2);
        end
      end
    end
    foreach (g_contexts[n]) begin
      for (int page = 0; page < 16; page++) begin
        // tables are read as loads at the G stage, so their pool stays readable
        map_page(g_contexts[n], 1'b1, 44'h8_0000 + 44'(page), 0,
                 make_leaf(random_frame(0, 56, 1'b1), 1'b1) | 64'h2);
      end
    end

    foreach (targets[n]) begin
      if ($urandom_range(0, 99) < 50) inject(targets[n]);
    end
  endfunction

  // TRACKER, MEMORY AND FENCE DRIVER
  typedef struct {
    target_t target;
    int      accept_cycle;
    int      accept_seq;
    bit      starve;
  } walk_t;

  // Read data is taken when the AR is accepted, so that a read in flight
  // across a page-table change returns the old PTE.
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [PA_W-1:0]     addr;
    int                  beats;
    int                  sent;
    logic [63:0]         data[8];
    logic                error[8];
    int                  due;
  } read_t;

  typedef struct {
    fence_t    fence;
    bit [55:0] addr[$];
    bit [63:0] value[$];
  } action_t;

  int        cycle;
  walk_t     outstanding[int];
  int        free_entries[$];
  target_t   offer_queue[$];
  bit        offer_starve;
  int        offer_percent;
  bit        req_taken;
  bit        req_starve;
  read_t     reads[$];
  bit [15:0] id_busy;
  int        ready_percent;
  int        latency_min;
  int        latency_max;
  int        beat_percent;
  int        ar_count;
  int        line_count;
  int        pwc_hits;
  int        gtlb_hits;
  int        pwc_fills;
  int        gtlb_fills;
  int        line_cases;
  int        g_cases;
  walk_result_t last_result;
  action_t   actions[$];
  int        seq_now;
  int        seq_last;
  int        seq_of_epoch[16];
  int        epoch_now;
  bit        ack_wait;
  int        ack_deadline;
  int        reset_cycles;
  bit        request_after_reset;
  bit        expect_accept;
  int        last_done_cycle;
  int        walks_done;
  int        fences_sent;
  int        resets_done;
  int        changed_in_flight;
  int        starve_done;
  int        starve_worst;
  int        held_leaf_changes;

  // result coverage
  int        seen[string];

  function automatic void note(string kind);
    if (seen.exists(kind)) seen[kind]++;
    else seen[kind] = 1;
  endfunction

  function automatic void abandon_all();
    foreach (outstanding[entry]) free_entries.push_back(entry);
    outstanding.delete();
    reads      = {};
    id_busy    = '0;
    ack_wait   = 1'b0;
  endfunction

  always @(negedge clk) begin
    // reset
    if (reset_cycles > 0) begin
      if (rst_n) begin
        seq_now++;
        epoch_now               = 0;
        seq_of_epoch[epoch_now] = seq_now;
      end
      rst_n          = 1'b0;
      reset_cycles--;
      walk_req_valid = 1'b0;
      beat_valid     = 1'b0;
      inv_valid      = 1'b0;
      rd_ready       = 1'b0;
      abandon_all();
      req_taken = 1'b0;
    end else if (!rst_n) begin
      rst_n = 1'b1;
      if (request_after_reset && offer_queue.size() > 0) begin
        walk_req.entry = TRACKER_W'(free_entries[0]);
        walk_req.vpn   = offer_queue[0].vpn;
        walk_req.ctx   = contexts[offer_queue[0].ctx_index];
        walk_req_valid = 1'b1;
        req_starve     = 1'b0;
        expect_accept  = 1'b1;
      end
    end else begin
      // walk requests, held until taken
      if (req_taken || !walk_req_valid) begin
        walk_req_valid = 1'b0;
        if (offer_queue.size() > 0 && free_entries.size() > 0
            && $urandom_range(0, 99) < offer_percent) begin
          automatic int pick = $urandom_range(0, free_entries.size() - 1);
          walk_req.entry = TRACKER_W'(free_entries[pick]);
          walk_req.vpn   = offer_queue[0].vpn;
          walk_req.ctx   = contexts[offer_queue[0].ctx_index];
          // fields a mode ignores carry noise
          if (walk_req.ctx.s1_mode == MODE_BARE) walk_req.ctx.asid = ASID_W'($urandom);
          if (!walk_req.ctx.v) begin
            walk_req.ctx.vmid   = VMID_W'($urandom);
            walk_req.ctx.g_mode = mode_e'($urandom_range(0, 2));
          end
          walk_req_valid = 1'b1;
          req_starve     = offer_starve;
        end
      end
      req_taken = 1'b0;

      // AR back-pressure
      rd_ready = ($urandom_range(0, 99) < ready_percent);

      // one beat a cycle, in any order across contexts
      beat_valid = 1'b0;
      begin
        automatic int due[$];
        foreach (reads[n]) if (reads[n].due <= cycle) due.push_back(n);
        if (due.size() > 0 && $urandom_range(0, 99) < beat_percent) begin
          automatic int n = due[$urandom_range(0, due.size() - 1)];
          automatic int k = reads[n].sent;
          beat.id    = reads[n].id;
          beat.data  = reads[n].data[k];
          beat.error = reads[n].error[k];
          beat.last  = (k == reads[n].beats - 1);
          beat_valid = 1'b1;
          reads[n].sent = k + 1;
          if (beat.last) begin
            id_busy[reads[n].id] = 1'b0;
            reads.delete(n);
          end
        end else begin
          beat      = '0;
          beat.id   = AXI_ID_W'($urandom);
          beat.data = random64();
        end
      end

      // fence broadcast with its page-table changes
      inv_valid = 1'b0;
      if (!ack_wait && actions.size() > 0) begin
        automatic action_t action = actions.pop_front();
        seq_now++;
        epoch_now               = (epoch_now + 1) % 16;
        seq_of_epoch[epoch_now] = seq_now;
        foreach (action.addr[n]) memory.change(action.addr[n], action.value[n], seq_now);
        inv.epoch    = EPOCH_W'(epoch_now);
        inv.fence    = action.fence;
        inv_valid    = 1'b1;
        ack_wait     = 1'b1;
        ack_deadline = cycle + 3;
        fences_sent++;
      end
    end
  end

  // MONITOR
  function automatic string show(walk_result_t r);
    return $sformatf("fault %0d at %0d%s%s implicit %0d s1pv %0d gpa %h level %0d guest %0d global %0d ppn %h s1 %b g %b",
                     r.fault, r.fault_level, r.fault_g_stage ? " G" : "", r.fault_s1_leaf ? " S1" : "", r.implicit,
                     r.s1_perm_valid, r.gpa, r.xlate.level,
                     r.xlate.guest_level, r.xlate.is_global, r.xlate.ppn, r.xlate.s1_perm,
                     r.xlate.g_perm);
  endfunction

  function automatic void cover_result(ctx_t ctx, walk_result_t r);
    note($sformatf("v%0d s1 %0d g %0d", ctx.v, ctx.s1_mode, ctx.v ? ctx.g_mode : 0));
    if (r.fault != FAULT_NONE) begin
      note($sformatf("fault %0d at level %0d%s", r.fault, r.fault_level,
                     r.fault_g_stage ? " G stage" : ""));
    end
    unique case (r.fault)
      FAULT_NONE: begin
        note($sformatf("level %0d guest %0d", r.xlate.level, r.xlate.guest_level));
        if (r.xlate.is_global) note("global");
        if (!r.xlate.s1_perm.w && r.xlate.s1_perm.r) note("s1 clean");
        if (!r.xlate.g_perm.w && r.xlate.g_perm.r && ctx.v) note("g clean");
      end
      FAULT_PAGE: note("page fault");
      FAULT_GUEST_PAGE: note(r.implicit ? "guest fault implicit" : "guest fault final");
      default: note(r.s1_perm_valid ? "access fault final G" : "access fault");
    endcase
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > CYCLE_LIMIT) $fatal(1, "cycle watchdog: %0d cycles", cycle);
    if (outstanding.size() > 0 && cycle - last_done_cycle > STALL_LIMIT) begin
      $fatal(1, "cycle watchdog: no walk finished in %0d cycles", STALL_LIMIT);
    end

    // walk cache activity, for coverage only
    if (rst_n) begin
      if (dut.pwc_take) pwc_hits++;
      if (dut.gtlb_take) gtlb_hits++;
      if (dut.gtlb_fill) gtlb_fills++;
      if (dut.wb_valid_r && dut.wb_overtaken) restarts++;
      if (dut.u_pwc.commit_here != '0) pwc_fills++;
    end

    if (!rst_n) begin
      // The walk request ready may stay high, because the tracker's valid is low in reset
      check(!rd_valid && !walk_done_valid && !inv_ack, "a port is active in reset");
      last_done_cycle = cycle;
    end else begin
      if (expect_accept) begin
        check(walk_req_valid && walk_req_ready, "request in the first cycle after reset refused");
        expect_accept = 1'b0;
      end

      // walk done
      if (walk_done_valid) begin
        automatic int           entry = int'(walk_done.entry);
        automatic int           s = seq_of_epoch[walk_done.epoch];
        automatic walk_result_t expected;
        automatic walk_result_t at_accept;
        automatic ctx_t         ctx;
        check(outstanding.exists(entry), $sformatf("walk done for entry %0d with no walk", entry));
        check(s == seq_last, $sformatf("walk done with epoch %0d, pool should be at sequence %0d",
                                       walk_done.epoch, seq_last));
        if (outstanding.exists(entry)) begin
          automatic walk_t w = outstanding[entry];
          ctx      = contexts[w.target.ctx_index];
          expected = model.walk(ctx, w.target.vpn, s);
          last_result = walk_done.result;
          check(walk_done.result == expected,
                $sformatf("entry %0d ctx_index %0d vpn %h\n  got      %s\n  expected %s", entry,
                          w.target.ctx_index, w.target.vpn, show(walk_done.result), show(expected)));
          cover_result(ctx, expected);
          at_accept = model.walk(ctx, w.target.vpn, w.accept_seq);
          if (at_accept != expected) changed_in_flight++;
          if (w.starve) begin
            starve_done++;
            if (cycle - w.accept_cycle > starve_worst) starve_worst = cycle - w.accept_cycle;
            check(cycle - w.accept_cycle <= STARVE_BOUND,
                  $sformatf("walk starved for %0d cycles by unrelated fences",
                            cycle - w.accept_cycle));
          end
          outstanding.delete(entry);
          free_entries.push_back(entry);
          walks_done++;
        end
        last_done_cycle = cycle;
      end

      // walk accepted
      if (walk_req_valid && walk_req_ready) begin
        automatic walk_t w;
        automatic int    entry = int'(walk_req.entry);
        w.target       = offer_queue.pop_front();
        w.accept_cycle = cycle;
        w.accept_seq   = seq_last;
        w.starve       = req_starve;
        outstanding[entry] = w;
        foreach (free_entries[n]) begin
          if (free_entries[n] == entry) begin
            free_entries.delete(n);
            break;
          end
        end
        req_taken = 1'b1;
      end

      // reads
      if (rd_valid && rd_ready) begin
        automatic read_t r;
        check(!id_busy[rd.id], $sformatf("second read outstanding on ID %0d", rd.id));
        check(rd.line ? (rd.addr[5:0] == 6'd0) : (rd.addr[2:0] == 3'd0),
              "read is not one aligned PTE or line");
        id_busy[rd.id] = 1'b1;
        r.id    = rd.id;
        r.addr  = rd.addr;
        r.beats = rd.line ? 8 : 1;
        r.sent  = 0;
        for (int n = 0; n < r.beats; n++) begin
          r.data[n]  = memory.read(rd.addr + 56'(8 * n));
          r.error[n] = memory.is_error(rd.addr + 56'(8 * n));
        end
        r.due = cycle + $urandom_range(latency_min, latency_max);
        reads.push_back(r);
        ar_count++;
        if (rd.line) line_count++;
      end

      // acknowledge
      if (inv_ack) begin
        check(ack_wait, "acknowledge without a broadcast");
        ack_wait = 1'b0;
      end else if (ack_wait && cycle > ack_deadline) begin
        check(1'b0, "broadcast not acknowledged");
        ack_wait = 1'b0;
      end
    end
    seq_last = seq_now;
  end

  // SEQUENCES
  function automatic fence_t random_fence(target_t target);
    fence_t fence = '0;
    ctx_t   ctx = contexts[target.ctx_index];
    fence.kind     = ctx.v ? FENCE_HFENCE_VVMA : FENCE_SFENCE_VMA;
    fence.has_vmid = ctx.v;
    fence.vmid     = ctx.vmid;
    fence.has_asid = ($urandom_range(0, 1) == 0);
    fence.asid     = ($urandom_range(0, 3) == 0) ? ASID_W'($urandom) : ctx.asid;
    fence.has_addr = 1'b1;
    fence.addr     = random64();
    return fence;
  endfunction

  // A page-table change for a walk, with the fence that covers it.
  function automatic bit make_change(target_t target, int kind, output action_t action);
    ctx_t         ctx = contexts[target.ctx_index];
    walk_result_t r;
    load_t        loads[$];
    load_t        s1_loads[$];
    load_t        g_loads[$];
    load_t        pick;
    bit [63:0]    value;
    bit           global_path;
    action.addr  = {};
    action.value = {};
    r     = model.walk(ctx, target.vpn, NOW);
    loads = model.trace;
    global_path = 1'b0;
    foreach (loads[n]) begin
      if (loads[n].g_stage) begin
        if (loads[n].final_gpa || target.ctx_index == IMPLICIT_CONTEXT) g_loads.push_back(loads[n]);
      end
      else begin
        s1_loads.push_back(loads[n]);
        if (loads[n].pte[5]) global_path = 1'b1;
      end
    end
    action.fence = random_fence(target);
    action.fence.has_asid = action.fence.has_asid && !global_path;
    action.fence.asid     = ctx.asid;
    if (kind < 0) kind = $urandom_range(0, 4);
    unique case (kind)
      0, 1: begin
        // first-stage leaf or the PTE the walk stopped at, fenced by address
        if (s1_loads.size() == 0) return 1'b0;
        pick = s1_loads[$];
        if (is_pointer(pick.pte) && pick.pte[63:54] == 0 && pick.pte[7:6] == 0 && pick.level > 0) begin
          return 1'b0;
        end
        if ($urandom_range(0, 2) == 0 || !leaf_pool.exists(target.ctx_index)
            || !leaf_pool[target.ctx_index].exists(pick.level)) begin
          value = 64'd0;
        end else begin
          bit [63:0] pool[$] = leaf_pool[target.ctx_index][pick.level];
          value = pool[$urandom_range(0, pool.size() - 1)];
        end
        if (value[5]) action.fence.has_asid = 1'b0;
        begin
          bit [37:0] vpn = target.vpn;
          for (int b = 0; b < 9 * pick.level; b++) vpn[b] = 1'($urandom);
          action.fence.addr = {{14{vpn[37]}}, vpn, 12'($urandom)};
        end
      end
      2: begin
        // first-stage pointer, fenced without an address
        int candidates[$];
        foreach (s1_loads[n]) if (is_pointer(s1_loads[n].pte)) candidates.push_back(n);
        if (candidates.size() == 0) return 1'b0;
        pick  = s1_loads[candidates[$urandom_range(0, candidates.size() - 1)]];
        value = ($urandom_range(0, 1) == 0) ? 64'd0 : make_pointer(alloc_host_table(1), 1'b0);
        action.fence.has_addr = 1'b0;
      end
      default: begin
        // G stage, fenced by HFENCE.GVMA
        if (g_loads.size() == 0) return 1'b0;
        pick  = g_loads[$urandom_range(0, g_loads.size() - 1)];
        value = pick.pte;
        unique case ($urandom_range(0, 2))
          0: value = 64'd0;
          1: value[4] = 1'b0;
          default: begin
            if (is_pointer(value)) value = 64'd0;
            else value[53:10] = random_frame(pick.level, 56, 1'b1);
          end
        endcase
        // An address fence names the guest physical address the changed
        // leaf maps; a changed pointer needs a fence without one.
        action.fence          = '0;
        action.fence.kind     = FENCE_HFENCE_GVMA;
        action.fence.has_vmid = ($urandom_range(0, 3) != 0);
        action.fence.vmid     = ctx.vmid;
        action.fence.has_addr = ($urandom_range(0, 1) == 0) && !is_pointer(pick.pte)
                             && !is_pointer(value);
        action.fence.addr     = 64'(pick.gpa);
      end
    endcase
    action.addr.push_back(pick.pa);
    action.value.push_back(value);
    return 1'b1;
  endfunction

  // Whether a read of the walk's final G-stage translation is in flight.
  function automatic bit reading_final_g(target_t target);
    ctx_t         ctx = contexts[target.ctx_index];
    walk_result_t r;
    if (!ctx.v || ctx.s1_mode == MODE_BARE) return 1'b0;
    r = model.walk(ctx, target.vpn, NOW);
    foreach (model.trace[n]) begin
      if (model.trace[n].g_stage && model.trace[n].final_gpa) begin
        foreach (reads[m]) if (reads[m].addr == model.trace[n].pa) return 1'b1;
        if (rd_valid && rd.addr == model.trace[n].pa) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_drain();
    while (offer_queue.size() > 0 || outstanding.size() > 0 || walk_req_valid) @(posedge clk);
    while (actions.size() > 0 || ack_wait) @(posedge clk);
  endtask

  task automatic offer_random(int count);
    for (int n = 0; n < count; n++) offer_queue.push_back(targets[$urandom_range(0, targets.size() - 1)]);
  endtask

  task automatic unrelated_fence(int kind_of);
    action_t action;
    fence_t  fence = '0;
    ctx_t    ctx = contexts[(kind_of % 2 == 0) ? 2 : 11];
    fence.kind     = ctx.v ? FENCE_HFENCE_VVMA : FENCE_SFENCE_VMA;
    fence.has_vmid = ctx.v;
    fence.vmid     = ctx.vmid;
    fence.has_asid = ($urandom_range(0, 1) == 0);
    fence.asid     = ctx.asid;
    fence.has_addr = 1'b1;
    fence.addr     = {16'hffff, 1'b1, 47'(random64())};  // top VPN bit set
    action.fence   = fence;
    action.addr    = {};
    action.value   = {};
    actions.push_back(action);
  endtask

  // WALK CACHE DIRECTED CASES
  task automatic walk_one(target_t target, output walk_result_t result, output int reads);
    int start_reads = ar_count;
    offer_queue.push_back(target);
    wait_drain();
    reads  = ar_count - start_reads;
    result = last_result;
  endtask

  task automatic change_and_fence(bit [55:0] addr[$], bit [63:0] value[$], fence_t fence);
    action_t action;
    action.fence = fence;
    action.addr  = addr;
    action.value = value;
    actions.push_back(action);
    wait_drain();
  endtask

  // Maps the final guest physical page of a first-stage leaf in the G stage.
  function automatic void map_final(int c, bit [37:0] vpn);
    ctx_t         ctx = contexts[c];
    walk_result_t r;
    if (!ctx.v || ctx.g_mode == MODE_BARE) return;
    r = model.walk(ctx, vpn, NOW);
    if (r.fault == FAULT_GUEST_PAGE && !r.implicit) begin
      map_page(c, 1'b1, r.gpa[55:12], $urandom_range(0, 1),
               make_leaf(random_frame(1, 56, 1'b1), 1'b1));
    end
  endfunction

  // Address of the last first-stage PTE a walk reads.
  function automatic bit [55:0] last_s1_pte(int c, bit [37:0] vpn);
    walk_result_t r;
    bit [55:0]    pa = '0;
    r = model.walk(contexts[c], vpn, NOW);
    foreach (model.trace[n]) if (!model.trace[n].g_stage) pa = model.trace[n].pa;
    return pa;
  endfunction

  function automatic fence_t s1_address_fence(int c, bit [37:0] vpn);
    fence_t fence = '0;
    ctx_t   ctx = contexts[c];
    fence.kind     = ctx.v ? FENCE_HFENCE_VVMA : FENCE_SFENCE_VMA;
    fence.has_vmid = ctx.v;
    fence.vmid     = ctx.vmid;
    fence.has_addr = 1'b1;
    fence.addr     = {{14{vpn[37]}}, vpn, 12'h000};
    return fence;
  endfunction

  // One level-1 line holds a pointer, a 2 MiB leaf, an invalid PTE and a
  // second pointer. The leaf and the invalid PTE then change under address
  // fences, which leave the line cached, and the walks must see the change.
  task automatic line_case(int c);
    ctx_t         ctx = contexts[c];
    bit [37:0]    base;
    bit [37:0]    vpn[4];
    target_t      target[4];
    walk_result_t result;
    walk_result_t old_result;
    int           reads;
    int           hits;
    int           width = ctx.v ? g_width(ctx) : 56;
    bit [55:0]    addr[$];
    bit [63:0]    value[$];
    base = random_vpn(ctx);
    base[11:0] = '0;
    for (int slot = 0; slot < 4; slot++) begin
      vpn[slot] = base + 38'(slot * 512) + 38'($urandom_range(0, 511));
      target[slot].ctx_index = c;
      target[slot].vpn = vpn[slot];
    end
    map_page(c, 1'b0, 44'(vpn[0]), 0, make_leaf(random_frame(0, width, !ctx.v), 1'b0));
    map_page(c, 1'b0, 44'(vpn[1]), 1, make_leaf(random_frame(1, width, !ctx.v), 1'b0));
    map_page(c, 1'b0, 44'(vpn[3]), 0, make_leaf(random_frame(0, width, !ctx.v), 1'b0));
    foreach (vpn[slot]) map_final(c, vpn[slot]);

    walk_one(target[0], result, reads);
    hits = pwc_hits;
    walk_one(target[3], result, reads);
    check(pwc_hits - hits >= (ctx.s1_mode == MODE_SV48 ? 3 : 2),
          $sformatf("context %0d: walk through a cached line missed the walk cache", c));
    if (!ctx.v) check(reads == 1, $sformatf("cached pointer path read %0d PTEs, not 1", reads));
    walk_one(target[1], old_result, reads);
    check(old_result.fault == FAULT_NONE && old_result.xlate.guest_level == LEVEL_2M,
          "2 MiB leaf in the line not translated");
    walk_one(target[2], result, reads);
    check(result.fault == FAULT_PAGE, "invalid PTE in the line did not fault");

    // new leaf in place of the old one, and a leaf in place of the invalid PTE
    addr  = {last_s1_pte(c, vpn[1])};
    value = {make_leaf(random_frame(1, width, !ctx.v), 1'b0)};
    change_and_fence(addr, value, s1_address_fence(c, vpn[1]));
    addr  = {last_s1_pte(c, vpn[2])};
    value = {make_leaf(random_frame(1, width, !ctx.v), 1'b0)};
    change_and_fence(addr, value, s1_address_fence(c, vpn[2]));
    map_final(c, vpn[1]);
    map_final(c, vpn[2]);

    hits = pwc_hits;
    walk_one(target[1], result, reads);
    check(result.fault == FAULT_NONE && result.xlate.ppn != old_result.xlate.ppn,
          "changed leaf in a cached line returned the old page after its fence");
    walk_one(target[2], result, reads);
    check(result.fault == FAULT_NONE, "leaf written over an invalid PTE faults after its fence");
    walk_one(target[0], result, reads);
    check(pwc_hits > hits, "address fences emptied the walk cache");
    line_cases++;
  endtask

  // A G-stage leaf of the final address and one of a VS-stage table change
  // under HFENCE.GVMA, once by address and once for the whole VMID.
  task automatic g_case(int c);
    ctx_t         ctx = contexts[c];
    target_t      target;
    walk_result_t result;
    walk_result_t old_result;
    walk_result_t expected;
    int           reads;
    int           hits;
    load_t        final_leaf;
    load_t        table_leaf;
    bit [55:0]    addr[$];
    bit [63:0]    value[$];
    fence_t       fence = '0;
    target.ctx_index = c;
    // A random table page may be execute-only at the G stage, which faults
    // the walk, so look for a target that translates.
    for (int attempt = 0; attempt < 16; attempt++) begin
      target.vpn = random_vpn(ctx);
      make_target(c, target.vpn, target);
      walk_one(target, old_result, reads);
      if (old_result.fault == FAULT_NONE) break;
    end
    if (old_result.fault != FAULT_NONE) begin
      check(1'b0, "G-stage case found no target that translates");
      return;
    end
    hits = gtlb_hits;
    walk_one(target, old_result, reads);
    check(gtlb_hits > hits, "second walk missed the G-stage TLB");

    void'(model.walk(ctx, target.vpn, NOW));
    foreach (model.trace[n]) begin
      if (model.trace[n].g_stage && model.trace[n].final_gpa) final_leaf = model.trace[n];
    end
    foreach (model.trace[n]) begin
      if (model.trace[n].g_stage && !model.trace[n].final_gpa) table_leaf = model.trace[n];
    end

    // final leaf moved, fenced at its guest physical address
    fence.kind     = FENCE_HFENCE_GVMA;
    fence.has_vmid = 1'b1;
    fence.vmid     = ctx.vmid;
    fence.has_addr = 1'b1;
    fence.addr     = 64'(final_leaf.gpa);
    begin
      bit [63:0] moved = final_leaf.pte;
      moved[53:10] = random_frame(final_leaf.level, 56, 1'b1);
      value = {moved};
      addr  = {final_leaf.pa};
    end
    change_and_fence(addr, value, fence);
    walk_one(target, result, reads);
    check(result.fault == FAULT_NONE && result.xlate.ppn != old_result.xlate.ppn,
          "G-stage leaf moved under HFENCE.GVMA by address, old page returned");

    // table page moved to a fresh host page holding another leaf, fenced for the VMID
    begin
      bit [43:0] frame = random_frame(table_leaf.level, 56, 1'b1);
      bit [55:0] low = table_leaf.gpa & ((56'd1 << (12 + 9 * table_leaf.level)) - 1);
      bit [63:0] leaf = make_leaf(random_frame(0, g_width(ctx), 1'b0), 1'b0);
      bit [63:0] moved = table_leaf.pte;
      check(table_leaf.level == 0, "VS-stage table not mapped by a 4 KiB G-stage page");
      moved[53:10] = frame;
      value = {moved, leaf};
      addr  = {table_leaf.pa, {frame, 12'h000} + low};
    end
    fence.has_addr = 1'b0;
    change_and_fence(addr, value, fence);
    map_final(c, target.vpn);
    expected = model.walk(ctx, target.vpn, NOW);
    walk_one(target, result, reads);
    check(result == expected && expected.xlate.ppn != old_result.xlate.ppn,
          "VS-stage table moved in the G stage under HFENCE.GVMA, old page returned");
    g_cases++;
  endtask

  // DENSE UNRELATED BROADCASTS
  // A context walks pages of one 2 MiB region, one walk at a time, while
  // broadcasts that cover none of its walk cache entries come two or three
  // cycles apart. The first walk fills the walk caches and every later walk
  // reads its first-stage leaf only.
  localparam int DENSE_PAGES = 24;
  localparam int DENSE_LATENCY = 50;
  localparam int SWEEP_LATENCY = 12;
  localparam int SWEEP_SPAN = SWEEP_LATENCY + 14;  // offsets past the line's last write
  localparam int SWEEP_PAGES = 8;
  localparam int READ_WAIT = 2000;

  bit dense_on;
  int dense_ctx;
  int dense_sent;
  int dense_cases;
  int sweep_rounds;

  function automatic bit [63:0] plain_pointer(bit [55:0] table_addr);
    bit [63:0] pte = '0;
    pte[0]     = 1'b1;
    pte[53:10] = table_addr[55:12];
    return pte;
  endfunction

  // Fence address whose top first-stage index differs from the region's.
  function automatic bit [63:0] far_address(ctx_t ctx, bit [37:0] vpn);
    bit [37:0] far = vpn;
    if (ctx.s1_mode == MODE_SV48) begin
      far[35] = !far[35];
      far[37:36] = {2{far[35]}};
    end else begin
      far[26] = !far[26];
      far[37:27] = {11{far[26]}};
    end
    return {{14{far[37]}}, far, 12'($urandom)};
  endfunction

  function automatic fence_t dense_fence(ctx_t ctx, bit [37:0] vpn);
    fence_t fence = '0;
    fence.asid = ctx.asid;
    fence.vmid = ctx.vmid;
    if (!ctx.v) begin
      unique case ($urandom_range(0, 4))
        0: fence.kind = FENCE_HFENCE_GVMA;
        1: begin
          fence.kind     = FENCE_HFENCE_GVMA;
          fence.has_vmid = 1'b1;
          fence.vmid     = VMID_W'($urandom);
          fence.has_addr = 1'($urandom);
          fence.addr     = random64();
        end
        2: begin
          fence.kind     = FENCE_HFENCE_VVMA;
          fence.has_vmid = 1'($urandom);
          fence.vmid     = VMID_W'($urandom);
          fence.has_asid = 1'($urandom);
        end
        3: begin
          fence.kind     = FENCE_SFENCE_VMA;
          fence.has_asid = 1'b1;
          fence.asid     = ctx.asid ^ ASID_W'(1);
        end
        default: begin
          fence.kind     = FENCE_SFENCE_VMA;
          fence.has_asid = 1'($urandom);
          fence.has_addr = 1'b1;
          fence.addr     = far_address(ctx, vpn);
        end
      endcase
    end else begin
      unique case ($urandom_range(0, 4))
        0: begin
          fence.kind     = FENCE_HFENCE_GVMA;
          fence.has_vmid = 1'b1;
          fence.vmid     = ctx.vmid ^ VMID_W'(1);
          fence.has_addr = 1'($urandom);
          fence.addr     = random64();
        end
        1: begin
          fence.kind     = FENCE_HFENCE_VVMA;
          fence.has_vmid = 1'b1;
          fence.has_asid = 1'b1;
          fence.asid     = ctx.asid ^ ASID_W'(1);
        end
        2: begin
          fence.kind     = FENCE_HFENCE_VVMA;
          fence.has_vmid = 1'b1;
          fence.vmid     = ctx.vmid ^ VMID_W'(1);
        end
        3: begin
          fence.kind     = FENCE_HFENCE_VVMA;
          fence.has_vmid = 1'b1;
          fence.has_asid = 1'($urandom);
          fence.has_addr = 1'b1;
          fence.addr     = far_address(ctx, vpn);
        end
        default: begin
          fence.kind     = FENCE_SFENCE_VMA;
          fence.has_asid = 1'($urandom);
          fence.asid     = ASID_W'($urandom);
        end
      endcase
    end
    return fence;
  endfunction

  task automatic dense_fences(bit [37:0] vpn);
    while (dense_on) begin
      if (actions.size() == 0 && $urandom_range(0, 2) != 0) begin
        automatic action_t action;
        action.fence = dense_fence(contexts[dense_ctx], vpn);
        action.addr  = {};
        action.value = {};
        actions.push_back(action);
        dense_sent++;
      end
      @(posedge clk);
    end
  endtask

  task automatic walk_alone(target_t target, output int reads);
    int start_reads = ar_count;
    offer_queue.push_back(target);
    while (offer_queue.size() > 0 || outstanding.size() > 0 || walk_req_valid) @(posedge clk);
    reads = ar_count - start_reads;
  endtask

  // A fresh context whose first-stage leaves map one 2 MiB region. A guest
  // context gets 2 MiB G-stage leaves over its table pool and its data.
  function automatic int region_context(bit v, output bit [37:0] base, output target_t pages[$]);
    int c;
    c = add_context(v, MODE_SV39, v ? MODE_SV39 : MODE_BARE, -1);
    if (v) begin
      map_page(c, 1'b1, 44'h8_0000, 1, make_leaf(random_frame(1, 56, 1'b1), 1'b1) | 64'h2);
      map_page(c, 1'b1, 44'h4_0000, 1, make_leaf(random_frame(1, 56, 1'b1), 1'b1) | 64'h2);
    end
    base = random_vpn(contexts[c]);
    base[8:0]   = '0;
    base[37:26] = '0;
    pages = {};
    for (int n = 0; n < DENSE_PAGES; n++) begin
      target_t   page;
      bit [43:0] frame = v ? 44'h4_0000 + 44'(n) : random_frame(0, 56, 1'b1);
      page.ctx_index = c;
      page.vpn       = base + 38'(n);
      map_page(c, 1'b0, 44'(page.vpn), 0, make_leaf(frame, 1'b0));
      pages.push_back(page);
    end
    return c;
  endfunction

  task automatic dense_case(bit v);
    int        c;
    bit [37:0] base;
    target_t   pages[$];
    int        reads;
    int        first_reads;
    int        later_reads;
    int        over;
    int        sent_before = dense_sent;
    c = region_context(v, base, pages);
    ready_percent = 100;
    latency_min   = DENSE_LATENCY;
    latency_max   = DENSE_LATENCY;
    beat_percent  = 100;
    offer_percent = 100;
    dense_ctx     = c;
    dense_on      = 1'b1;
    fork
      dense_fences(base);
    join_none
    walk_alone(pages[0], first_reads);
    over = 0;
    later_reads = 0;
    for (int n = 1; n < DENSE_PAGES; n++) begin
      walk_alone(pages[n], reads);
      later_reads += reads;
      if (reads != 1) over++;
    end
    dense_on = 1'b0;
    wait_drain();
    check(over == 0, $sformatf("context %0d: %0d of %0d walks under unrelated broadcasts read more than their leaf",
                               c, over, DENSE_PAGES - 1));
    $display("walker_pool: dense broadcasts v%0d, %0d broadcasts, first walk %0d reads, %0d later walks %0d reads",
             v, dense_sent - sent_before, first_reads, DENSE_PAGES - 1, later_reads);
    dense_cases++;
  endtask

  // COVERING BROADCASTS DURING WALK CACHE FILLS
  // A walk reads a line or a G-stage PTE, and a broadcast that covers it,
  // with a change of the PTE, lands at each offset from the read's
  // acceptance to past its fill. The next walk through the same entry must
  // see the change.
  task automatic wait_read(bit [55:0] addr, bit line, output bit seen);
    seen = 1'b0;
    for (int n = 0; n < READ_WAIT && !seen; n++) begin
      @(posedge clk);
      seen = rd_valid && rd_ready && (rd.line == line)
          && (rd.addr == (line ? {addr[55:6], 6'd0} : addr));
    end
  endtask

  task automatic sweep_round(target_t first, target_t second, bit [55:0] read_addr, bit line,
                             int offset, bit [55:0] addr, bit [63:0] value, fence_t fence,
                             fence_t flush);
    bit      seen;
    action_t action;
    action.fence = flush;
    action.addr  = {};
    action.value = {};
    actions.push_back(action);
    wait_drain();
    offer_queue.push_back(first);
    wait_read(read_addr, line, seen);
    check(seen, $sformatf("sweep: read of %h not seen", read_addr));
    repeat (offset) @(posedge clk);
    action.fence = fence;
    action.addr  = {addr};
    action.value = {value};
    actions.push_back(action);
    wait_drain();
    offer_queue.push_back(second);
    wait_drain();
    sweep_rounds++;
  endtask

  task automatic line_sweep();
    int        c;
    bit [37:0] base;
    target_t   pages[$];
    bit [55:0] root;
    bit [55:0] l1[2];
    bit [55:0] l0[3];
    bit [55:0] root_slot;
    bit [55:0] l1_slot[2];
    fence_t    fence = '0;
    int        active;
    c = region_context(1'b0, base, pages);
    root = {contexts[c].s1_root, 12'h000};
    foreach (l1[n]) l1[n] = alloc_host_table(1);
    foreach (l0[n]) l0[n] = alloc_host_table(1);
    root_slot = root + 56'(base[26:18]) * 8;
    foreach (l1[n]) l1_slot[n] = l1[n] + 56'(base[17:9]) * 8;
    memory.write(root_slot, plain_pointer(l1[0]));
    foreach (l1[n]) memory.write(l1_slot[n], plain_pointer(l0[n]));
    // The leaves are not global, because a global one keeps its old mapping
    // under the ASID fences below, which the model does not allow for.
    foreach (l0[n]) begin
      for (int page = 0; page < SWEEP_PAGES; page++) begin
        memory.write(l0[n] + 56'(base[8:0] + page) * 8,
                     make_leaf(random_frame(0, 56, 1'b1), 1'b0) & ~64'h20);
      end
    end
    ready_percent = 100;
    latency_min   = SWEEP_LATENCY;
    latency_max   = SWEEP_LATENCY;
    beat_percent  = 100;
    offer_percent = 100;
    fence.kind     = FENCE_SFENCE_VMA;
    fence.has_asid = 1'b1;
    fence.asid     = contexts[c].asid;

    // root line: the first-stage pointer to the level-1 table moves
    active = 0;
    for (int offset = 0; offset <= SWEEP_SPAN; offset++) begin
      active = 1 - active;
      sweep_round(pages[offset % SWEEP_PAGES], pages[(offset + 1) % SWEEP_PAGES], root_slot, 1'b1,
                  offset, root_slot, plain_pointer(l1[active]), fence, fence);
    end

    // level-1 line of the table now in use: its pointer to the leaf table moves
    for (int offset = 0; offset <= SWEEP_SPAN; offset++) begin
      bit [55:0] leaf_table = (offset % 2 == 0) ? l0[2] : l0[active];
      sweep_round(pages[offset % SWEEP_PAGES], pages[(offset + 1) % SWEEP_PAGES], l1_slot[active], 1'b1,
                  offset, l1_slot[active], plain_pointer(leaf_table), fence, fence);
    end
  endtask

  task automatic g_sweep();
    int        c;
    bit [37:0] base;
    target_t   pages[$];
    load_t     final_leaf;
    fence_t    fence = '0;
    fence_t    flush = '0;
    c = region_context(1'b1, base, pages);
    void'(model.walk(contexts[c], pages[0].vpn, NOW));
    foreach (model.trace[n]) if (model.trace[n].g_stage && model.trace[n].final_gpa) final_leaf = model.trace[n];
    check(final_leaf.level == 1, "sweep: data region not mapped by a 2 MiB G-stage leaf");
    ready_percent = 100;
    latency_min   = SWEEP_LATENCY;
    latency_max   = SWEEP_LATENCY;
    beat_percent  = 100;
    offer_percent = 100;
    flush.kind     = FENCE_HFENCE_GVMA;
    flush.has_vmid = 1'b1;
    flush.vmid     = contexts[c].vmid;
    for (int offset = 0; offset <= SWEEP_SPAN; offset++) begin
      bit [63:0] moved = final_leaf.pte;
      moved[53:10]   = random_frame(1, 56, 1'b1);
      fence          = flush;
      fence.has_addr = 1'(offset % 2);
      fence.addr     = 64'(final_leaf.gpa);
      sweep_round(pages[offset % SWEEP_PAGES], pages[(offset + 1) % SWEEP_PAGES], final_leaf.pa, 1'b0,
                  offset, final_leaf.pa, moved, fence, flush);
    end
  endtask

  // ASID FENCE STREAMS
  // One walk runs under fences without an address that name its ASID, one
  // every two to five cycles. A global walk, by its leaf or by a pointer, is
  // not covered and must finish under the stream with no more reads than
  // the same walk cold. A walk that is not global must be walked again and
  // finishes once the stream stops.
  localparam int STREAM_LIMIT = 300;  // fences before a global walk counts as stuck
  localparam int STREAM_COVERING = 40;

  int stream_cases;

  // Sets the G bits of a walk's first-stage PTEs: the leaf's, and that of
  // the last pointer. The leaf can be made invalid, for a fault under a
  // global pointer.
  function automatic void set_global(target_t target, bit leaf_global, bit pointer_global,
                                     bit leaf_invalid = 1'b0);
    walk_result_t r;
    load_t        s1_loads[$];
    r = model.walk(contexts[target.ctx_index], target.vpn, NOW);
    foreach (model.trace[n]) if (!model.trace[n].g_stage) s1_loads.push_back(model.trace[n]);
    foreach (s1_loads[n]) begin
      bit [63:0] pte = s1_loads[n].pte;
      if (!is_pointer(pte)) begin
        pte[5] = leaf_global;
        if (leaf_invalid) pte[0] = 1'b0;
      end else pte[5] = pointer_global && (n == s1_loads.size() - 2);
      memory.write(s1_loads[n].pa, pte);
    end
  endfunction

  function automatic fence_t space_fence(ctx_t ctx);
    fence_t fence = '0;
    fence.kind     = ctx.v ? FENCE_HFENCE_VVMA : FENCE_SFENCE_VMA;
    fence.has_vmid = ctx.v;
    fence.vmid     = ctx.vmid;
    fence.has_asid = 1'b1;
    fence.asid     = ctx.asid;
    return fence;
  endfunction

  function automatic fence_t flush_fence(ctx_t ctx);
    fence_t fence = '0;
    fence.kind     = ctx.v ? FENCE_HFENCE_GVMA : FENCE_SFENCE_VMA;
    fence.has_vmid = ctx.v;
    fence.vmid     = ctx.vmid;
    return fence;
  endfunction

  task automatic send_fence(fence_t fence);
    action_t action;
    action.fence = fence;
    action.addr  = {};
    action.value = {};
    actions.push_back(action);
  endtask

  // Kind 0: global leaf, 1: global pointer above the leaf, 2: nothing global,
  // 3: invalid leaf under a global pointer, which faults.
  task automatic stream_case(bit v, int kind);
    int        c;
    bit [37:0] base;
    target_t   pages[$];
    target_t   target;
    ctx_t      ctx;
    int        cold_reads;
    int        start_reads;
    int        start_done;
    int        sent;
    int        reads;
    bit        finished_under;
    c      = region_context(v, base, pages);
    ctx    = contexts[c];
    target = pages[0];
    set_global(target, kind == 0, kind == 1 || kind == 3, kind == 3);
    check(model.walk(ctx, target.vpn, NOW).xlate.is_global == (kind != 2),
          $sformatf("stream: context %0d kind %0d, global bit of the walk not as planned", c, kind));
    ready_percent = 100;
    latency_min   = SWEEP_LATENCY;
    latency_max   = SWEEP_LATENCY;
    beat_percent  = 100;
    offer_percent = 100;

    // cold walk alone
    send_fence(flush_fence(ctx));
    wait_drain();
    walk_alone(target, cold_reads);

    // the same walk under the stream
    send_fence(flush_fence(ctx));
    wait_drain();
    start_reads = ar_count;
    start_done  = walks_done;
    sent        = 0;
    offer_queue.push_back(target);
    while ((kind == 2) ? (sent < STREAM_COVERING)
                       : (walks_done == start_done && sent < STREAM_LIMIT)) begin
      if (actions.size() == 0 && !ack_wait) begin
        send_fence(space_fence(ctx));
        sent++;
      end
      wait_cycles($urandom_range(2, 5));
    end
    finished_under = (walks_done != start_done);
    wait_drain();
    reads = ar_count - start_reads;
    check(walks_done == start_done + 1,
          $sformatf("stream: context %0d kind %0d gave %0d answers for one walk", c, kind,
                    walks_done - start_done));
    if (kind == 2) begin
      check(reads > cold_reads,
            $sformatf("stream: context %0d, walk that is not global read %0d times under covering fences, %0d cold",
                      c, reads, cold_reads));
    end else begin
      check(finished_under,
            $sformatf("stream: context %0d kind %0d, global walk not finished under %0d ASID fences",
                      c, kind, sent));
      check(reads <= cold_reads,
            $sformatf("stream: context %0d kind %0d, global walk read %0d times under ASID fences, %0d cold",
                      c, kind, reads, cold_reads));
    end
    $display("walker_pool: ASID fence stream v%0d kind %0d, %0d fences, %0d reads, %0d cold", v, kind,
             sent, reads, cold_reads);
    stream_cases++;
  endtask

  // BARE VS STAGE UNDER HFENCE.VVMA
  // HFENCE.VVMA orders VS-stage translation only, and a Bare VS stage has
  // none, so a stream of them naming the walk's VMID, with or without its
  // address, covers nothing. The walk must finish under the stream with no
  // more reads than the same walk cold.
  int bare_stream_cases;

  task automatic bare_stream_case(bit has_addr);
    int        c;
    ctx_t      ctx;
    target_t   target;
    fence_t    fence;
    int        cold_reads;
    int        start_reads;
    int        start_done;
    int        sent;
    int        reads;
    bit        finished_under;
    c   = add_context(1'b1, MODE_BARE, MODE_SV39, -1);
    ctx = contexts[c];
    make_target(c, random_vpn(ctx), target);
    check(model.walk(ctx, target.vpn, NOW).fault == FAULT_NONE,
          $sformatf("Bare VS stream: context %0d, walk faults", c));
    fence          = '0;
    fence.kind     = FENCE_HFENCE_VVMA;
    fence.has_vmid = 1'b1;
    fence.vmid     = ctx.vmid;
    fence.has_addr = has_addr;
    fence.addr     = 64'({target.vpn, 12'($urandom)});
    ready_percent = 100;
    latency_min   = SWEEP_LATENCY;
    latency_max   = SWEEP_LATENCY;
    beat_percent  = 100;
    offer_percent = 100;

    // cold walk alone
    send_fence(flush_fence(ctx));
    wait_drain();
    walk_alone(target, cold_reads);

    // the same walk under the stream
    send_fence(flush_fence(ctx));
    wait_drain();
    start_reads = ar_count;
    start_done  = walks_done;
    sent        = 0;
    offer_queue.push_back(target);
    while (walks_done == start_done && sent < STREAM_LIMIT) begin
      if (actions.size() == 0 && !ack_wait) begin
        send_fence(fence);
        sent++;
      end
      wait_cycles($urandom_range(2, 5));
    end
    finished_under = (walks_done != start_done);
    wait_drain();
    reads = ar_count - start_reads;
    check(walks_done == start_done + 1,
          $sformatf("Bare VS stream: context %0d gave %0d answers for one walk", c, walks_done - start_done));
    check(finished_under, $sformatf("Bare VS stream: context %0d, walk not finished under %0d HFENCE.VVMA%s",
                                    c, sent, has_addr ? " of its page" : ""));
    check(reads <= cold_reads,
          $sformatf("Bare VS stream: context %0d, walk read %0d times under HFENCE.VVMA, %0d cold", c, reads,
                    cold_reads));
    $display("walker_pool: HFENCE.VVMA stream over a Bare VS walk, address %0d, %0d fences, %0d reads, %0d cold",
             has_addr, sent, reads, cold_reads);
    bare_stream_cases++;
  endtask

  // FAULT POSITIONS
  // Each PTE that a walk reads is made invalid, and then fails its read, one
  // at a time, and a leaf at each level of each stage gets a fault of its
  // own. The answer must name the stage and level where the walk stopped,
  // which the case knows from where it changed the tables.
  int position_cases;
  int position_checks;
  int global_final_checks;  // final G-stage faults under a global first-stage leaf
  int restarts;

  // Where a walk stops when its n-th load fails. G-stage tables are shared
  // by the translations of every table page, so the walk stops at the first
  // load of the same PTE.
  function automatic void load_stop(ctx_t ctx, load_t loads[$], int first, output int level,
                                     output bit g_stage);
    int n = first;
    for (int m = first - 1; m >= 0; m--) if (loads[m].pa == loads[first].pa) n = m;
    g_stage = loads[n].g_stage;
    level   = loads[n].level;
    if (!loads[n].g_stage || ctx.s1_mode == MODE_BARE) return;
    if (loads[n].final_gpa) begin
      foreach (loads[m]) if (!loads[m].g_stage) level = loads[m].level;
    end else begin
      for (int m = loads.size() - 1; m > n; m--) if (!loads[m].g_stage) level = loads[m].level;
    end
  endfunction

  // Maps a page with leaves of the given levels and makes every G-stage leaf
  // over its tables readable, so that the walk translates.
  function automatic bit clean_target(int c, bit [37:0] vpn, int s1_level, int g_level);
    ctx_t         ctx = contexts[c];
    walk_result_t r;
    if (ctx.s1_mode != MODE_BARE) begin
      map_page(c, 1'b0, 44'(vpn), s1_level,
               make_leaf(random_frame(s1_level, ctx.v ? g_width(ctx) : 56, !ctx.v), 1'b0));
    end
    for (int attempt = 0; attempt < 16; attempt++) begin
      r = model.walk(ctx, vpn, NOW);
      if (r.fault == FAULT_NONE) return 1'b1;
      if (r.fault == FAULT_GUEST_PAGE && !r.implicit) begin
        map_page(c, 1'b1, r.gpa[55:12], g_level,
                 make_leaf(random_frame(g_level, 56, 1'b1), 1'b1));
      end else if (model.trace[$].g_stage && !model.trace[$].pte[1]) begin
        memory.write(model.trace[$].pa, model.trace[$].pte | 64'h2);
      end else begin
        return 1'b0;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit fresh_target(int c, int s1_level, int g_level, output target_t target);
    target.ctx_index = c;
    for (int attempt = 0; attempt < 8; attempt++) begin
      target.vpn = random_vpn(contexts[c]);
      if (clean_target(c, target.vpn, s1_level, g_level)) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic check_position(target_t target, fault_e fault, int level, bit g_stage,
                                string what);
    walk_result_t result;
    walk_result_t expected;
    int           reads;
    expected = model.walk(contexts[target.ctx_index], target.vpn, NOW);
    walk_one(target, result, reads);
    check(result == expected,
          $sformatf("position: context %0d vpn %h, %s: answer differs from the model (%s)",
                    target.ctx_index, target.vpn, what, show(result)));
    check(result.fault == fault && result.fault_level == level_e'(level)
          && result.fault_g_stage == g_stage,
          $sformatf("position: context %0d vpn %h, %s: got fault %0d at %0d stage G %0d, expected %0d at %0d stage G %0d",
                    target.ctx_index, target.vpn, what, result.fault, result.fault_level,
                    result.fault_g_stage, fault, level, g_stage));
    // Two string literals of different lengths under ?: pad the shorter one
    // in Verilator, so the stage is named in two calls
    if (g_stage) note($sformatf("position fault %0d at level %0d G stage", fault, level));
    else note($sformatf("position fault %0d at level %0d", fault, level));
    position_checks++;
  endtask

  task automatic position_case(int c);
    ctx_t         ctx = contexts[c];
    target_t      target;
    load_t        loads[$];
    int           s1_count;
    int           g_count;
    int           level;
    bit           g_stage;
    if (!fresh_target(c, 0, 0, target)) begin
      check(1'b0, $sformatf("position: context %0d found no page that translates", c));
      return;
    end
    void'(model.walk(ctx, target.vpn, NOW));
    loads = model.trace;
    s1_count = 0;
    g_count  = 0;
    foreach (loads[n]) begin
      if (!loads[n].g_stage) s1_count++;
      else if (loads[n].final_gpa) g_count++;
    end
    check(s1_count == ((ctx.s1_mode == MODE_BARE) ? 0 : s1_levels(ctx))
          && g_count == ((!ctx.v || ctx.g_mode == MODE_BARE) ? 0 : g_levels(ctx)),
          $sformatf("position: context %0d walk does not read every level", c));

    // every PTE read, invalid and then failing its read
    foreach (loads[n]) begin
      load_stop(ctx, loads, n, level, g_stage);
      change_and_fence({loads[n].pa}, {loads[n].pte & ~64'h1}, flush_fence(ctx));
      check_position(target, g_stage ? FAULT_GUEST_PAGE : FAULT_PAGE, level, g_stage,
                     $sformatf("load %0d invalid", n));
      change_and_fence({loads[n].pa}, {loads[n].pte}, flush_fence(ctx));
      memory.set_error(loads[n].pa);
      check_position(target, FAULT_ACCESS, level, g_stage, $sformatf("load %0d read error", n));
      memory.clear_error(loads[n].pa);
    end

    // a leaf at each level of each stage
    for (int stage = 0; stage < 2; stage++) begin
      int levels;
      if (stage == 0 && ctx.s1_mode == MODE_BARE) continue;
      if (stage == 1 && (!ctx.v || ctx.g_mode == MODE_BARE)) continue;
      levels = (stage == 0) ? s1_levels(ctx) : g_levels(ctx);
      for (int leaf_level = 0; leaf_level < levels; leaf_level++) begin
        load_t     leaf;
        load_t     s1_leaf;
        bit [63:0] pte;
        int        s1_leaf_level;
        bit        global_leaf;
        if (!fresh_target(c, (stage == 0) ? leaf_level : 0, (stage == 1) ? leaf_level : 0,
                          target)) begin
          check(1'b0, $sformatf("position: context %0d found no page for a level %0d leaf", c,
                                leaf_level));
          continue;
        end
        void'(model.walk(ctx, target.vpn, NOW));
        foreach (model.trace[n]) begin
          if (!model.trace[n].g_stage) begin
            s1_leaf_level = model.trace[n].level;
            s1_leaf       = model.trace[n];
          end
          if ((stage == 0) ? !model.trace[n].g_stage : model.trace[n].final_gpa) begin
            leaf = model.trace[n];
          end
        end
        pte = leaf.pte;
        if (stage == 1) pte[4] = 1'b0;
        else if (leaf.level > 0) pte[10] = 1'b1;
        else pte[6] = 1'b0;
        // half of the final G-stage faults sit under a global first-stage leaf
        global_leaf = (stage == 1) && (ctx.s1_mode != MODE_BARE) && leaf_level[0];
        if (global_leaf) begin
          change_and_fence({leaf.pa, s1_leaf.pa}, {pte, s1_leaf.pte | 64'h20}, flush_fence(ctx));
        end else begin
          change_and_fence({leaf.pa}, {pte}, flush_fence(ctx));
        end
        check_position(target, (stage == 1) ? FAULT_GUEST_PAGE : FAULT_PAGE,
                       (stage == 1 && ctx.s1_mode != MODE_BARE) ? s1_leaf_level : leaf.level,
                       1'(stage), $sformatf("stage %0d leaf at level %0d%s", stage, leaf.level,
                                            global_leaf ? ", global first-stage leaf" : ""));
        check(!global_leaf || (last_result.xlate.is_global && last_result.fault_s1_leaf),
              $sformatf("position: context %0d final G-stage fault under a global leaf is not global",
                        c));
        if (global_leaf) begin
          change_and_fence({leaf.pa, s1_leaf.pa}, {leaf.pte, s1_leaf.pte}, flush_fence(ctx));
        end else begin
          change_and_fence({leaf.pa}, {leaf.pte}, flush_fence(ctx));
        end
        if (global_leaf) global_final_checks++;
      end
    end
    position_cases++;
  endtask

  // RESTART BY REGION
  // A walk waits for its level-2 PTE, which is invalid, or for the G-stage
  // leaf of that PTE's table page, which is invalid, when an address fence
  // lands. A fence inside the 1 GiB region of the invalid level-2 PTE
  // restarts the walk, and the PTE becomes a 1 GiB leaf with it. A fence
  // outside that region, in the same 512 GiB region, does not, and the walk
  // faults at level 2. No address fence restarts the walk over the G-stage
  // read, because no first-stage PTE decides that fault.
  localparam int REGION_LATENCY = 40;

  int region_cases;

  task automatic wait_pte_read(bit [55:0] addr, output bit seen);
    seen = 1'b0;
    for (int n = 0; n < READ_WAIT && !seen; n++) begin
      @(posedge clk);
      seen = rd_valid && rd_ready
          && (rd.line ? (rd.addr[55:6] == addr[55:6]) : (rd.addr == addr));
    end
  endtask

  task automatic region_case(bit v, bit g_read, bit in_region);
    int           c;
    ctx_t         ctx;
    target_t      target;
    load_t        loads[$];
    load_t        level2;
    load_t        stop;
    walk_result_t result;
    int           cold_reads;
    int           start_restarts;
    int           start_reads;
    bit           seen;
    bit [37:0]    fence_vpn;
    action_t      action;
    c = add_context(v, MODE_SV48, g_read ? MODE_SV48 : MODE_BARE, -1);
    ctx = contexts[c];
    // the guest table pool gets 4 KiB G-stage leaves, so one table page can fail alone
    if (g_read) begin
      for (int page = 0; page < 16; page++) begin
        map_page(c, 1'b1, 44'h8_0000 + 44'(page), 0,
                 make_leaf(random_frame(0, 56, 1'b1), 1'b1) | 64'h2);
      end
    end
    if (!fresh_target(c, 0, 0, target)) begin
      check(1'b0, $sformatf("region: context %0d found no page that translates", c));
      return;
    end
    void'(model.walk(ctx, target.vpn, NOW));
    loads = model.trace;
    foreach (loads[n]) begin
      if (!loads[n].g_stage && loads[n].level == 2) begin
        level2 = loads[n];
        stop   = loads[n];
        if (g_read) stop = loads[n-1];
      end
    end
    check(!g_read || (stop.g_stage && !stop.final_gpa && stop.level == 0),
          "region: G-stage leaf of the level-2 table not found");
    ready_percent = 100;
    latency_min   = REGION_LATENCY;
    latency_max   = REGION_LATENCY;
    beat_percent  = 100;
    offer_percent = 100;

    // cold walk to the fault
    change_and_fence({stop.pa}, {stop.pte & ~64'h1}, flush_fence(ctx));
    walk_one(target, result, cold_reads);
    check(result.fault == (g_read ? FAULT_GUEST_PAGE : FAULT_PAGE)
          && result.fault_level == LEVEL_1G && result.fault_g_stage == g_read,
          $sformatf("region: context %0d cold walk does not fault at level 2", c));

    // the same walk with an address fence while the read is in flight
    send_fence(flush_fence(ctx));
    wait_drain();
    start_restarts = restarts;
    start_reads    = ar_count;
    offer_queue.push_back(target);
    wait_pte_read(stop.pa, seen);
    check(seen, $sformatf("region: read of %h not seen", stop.pa));
    wait_cycles(3);
    fence_vpn = in_region ? (target.vpn ^ 38'($urandom_range(1, (1 << 18) - 1)))
                       : (target.vpn ^ (38'($urandom_range(1, 511)) << 18));
    action.fence = s1_address_fence(c, fence_vpn);
    action.addr  = {};
    action.value = {};
    if (in_region && !g_read) begin
      action.addr  = {level2.pa};
      action.value = {make_leaf(random_frame(2, 56, 1'b1), 1'b0)};
    end
    actions.push_back(action);
    wait_drain();
    result = last_result;
    check(restarts - start_restarts == ((in_region && !g_read) ? 1 : 0),
          $sformatf("region: context %0d, fence %s the region of the level-2 PTE restarted the walk %0d times",
                    c, in_region ? "inside" : "outside", restarts - start_restarts));
    if (in_region && !g_read) begin
      check(result.fault == FAULT_NONE && result.xlate.guest_level == LEVEL_1G,
            "region: walk restarted for a new 1 GiB leaf did not translate by it");
    end else begin
      check(result.fault == (g_read ? FAULT_GUEST_PAGE : FAULT_PAGE)
            && result.fault_level == LEVEL_1G && result.fault_g_stage == g_read
            && result.fault_s1_leaf == !g_read,
            $sformatf("region: context %0d walk under the fence does not fault at level 2", c));
      check((ar_count - start_reads > cold_reads) == (in_region && !g_read),
            $sformatf("region: context %0d read %0d PTEs under the fence, %0d cold", c,
                      ar_count - start_reads, cold_reads));
    end
    note($sformatf("region v%0d %s %s", v, g_read ? "G-stage read" : "first-stage read",
                   in_region ? "inside" : "outside"));
    region_cases++;
  endtask

  // WALK WORKLOAD
  // A 1 GiB guest footprint of 4 KiB pages over a random permutation of a
  // 1 GiB guest physical region, guest tables in their own pool, and 2 MiB
  // host pages over all guest memory at a fixed offset.
  localparam bit [55:0] WORK_DATA_GPA = 56'h0000_4000_0000;
  localparam bit [55:0] WORK_POOL_GPA = 56'h0001_0000_0000;
  localparam bit [55:0] WORK_HOST_OFFSET = 56'h0010_0000_0000;
  localparam bit [37:0] WORK_VPN = 38'h000_0800_0000;
  localparam int WORK_PAGES = 1 << 18;

  function automatic void work_g_map(int c, bit [55:0] gpa);
    bit [63:0] leaf = '0;
    leaf[7:0]   = 8'hdf;  // D A U X W R V
    leaf[53:10] = 44'((gpa + WORK_HOST_OFFSET) >> 12) & ~44'h1ff;
    map_page(c, 1'b1, gpa[55:12], 1, leaf);
  endfunction

  function automatic void work_write(bit [55:0] gpa, bit [63:0] pte);
    memory.write(gpa + WORK_HOST_OFFSET, pte);
  endfunction

  function automatic bit [63:0] work_pointer(bit [55:0] gpa);
    bit [63:0] pte = '0;
    pte[0]     = 1'b1;
    pte[53:10] = gpa[55:12];
    return pte;
  endfunction

  function automatic void build_workload();
    ctx_t      ctx = '0;
    int        perm[];
    bit [55:0] pool = WORK_POOL_GPA;
    bit [55:0] l3 = pool;
    bit [55:0] l2 = pool + 56'h1000;
    bit [55:0] l1 = pool + 56'h2000;
    bit [55:0] l0 = pool + 56'h3000;
    host_table_next = 56'h0000_1000_0000;
    ctx.v       = 1'b1;
    ctx.s1_mode = MODE_SV48;
    ctx.g_mode  = MODE_SV48;
    ctx.asid    = 16'h00a1;
    ctx.vmid    = 14'h0a1;
    ctx.g_root  = alloc_host_table(4) >> 12;
    ctx.s1_root = l3[55:12];
    contexts.push_back(ctx);
    for (bit [55:0] gpa = WORK_DATA_GPA; gpa < WORK_DATA_GPA + 56'h4000_0000; gpa += 56'h20_0000) begin
      work_g_map(0, gpa);
    end
    for (bit [55:0] gpa = WORK_POOL_GPA; gpa < l0 + 56'(512 * 4096); gpa += 56'h20_0000) begin
      work_g_map(0, gpa);
    end
    perm = new[WORK_PAGES];
    foreach (perm[n]) perm[n] = n;
    perm.shuffle();
    work_write(l3 + 56'(WORK_VPN[35:27]) * 8, work_pointer(l2));
    work_write(l2 + 56'(WORK_VPN[26:18]) * 8, work_pointer(l1));
    for (int l0_index = 0; l0_index < 512; l0_index++) begin
      work_write(l1 + 56'(l0_index) * 8, work_pointer(l0 + 56'(l0_index) * 4096));
    end
    for (int n = 0; n < WORK_PAGES; n++) begin
      bit [63:0] leaf = '0;
      leaf[7:0]   = 8'hc7;  // D A W R V
      leaf[53:10] = 44'(WORK_DATA_GPA >> 12) + 44'(perm[n]);
      work_write(l0 + 56'(n) * 8, leaf);
    end
  endfunction

  task automatic measure_workload();
    int        warm = 4000;
    int        window = 40000;
    int        walks_before;
    int        reads_before;
    int        start;
    real       reads_per_walk;
    real       cycles_per_walk;
    target_t   target;
    ready_percent = 100;
    latency_min   = 100;
    latency_max   = 100;
    beat_percent  = 100;
    offer_percent = 100;
    target.ctx_index = 0;
    for (int n = 0; n < warm; n++) begin
      target.vpn = WORK_VPN + 38'($urandom_range(0, WORK_PAGES - 1));
      offer_queue.push_back(target);
    end
    while (offer_queue.size() > 0) @(posedge clk);
    for (int n = 0; n < window; n++) begin
      target.vpn = WORK_VPN + 38'($urandom_range(0, WORK_PAGES - 1));
      offer_queue.push_back(target);
    end
    wait_cycles(200);
    walks_before = walks_done;
    reads_before = ar_count;
    start = cycle;
    wait_cycles(window);
    reads_per_walk  = real'(ar_count - reads_before) / real'(walks_done - walks_before);
    cycles_per_walk = real'(cycle - start) / real'(walks_done - walks_before);
    $display("walker_pool: workload window %0d cycles, %0d walks, %0d reads",
             cycle - start, walks_done - walks_before, ar_count - reads_before);
    $display("FIGURE reads_per_walk %0.2f target 2.5", reads_per_walk);
    $display("FIGURE cycles_per_walk %0.1f target 20", cycles_per_walk);
    while (offer_queue.size() > 1) void'(offer_queue.pop_back());
    wait_drain();
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    seq_now = 0;
    seq_last = 0;
    epoch_now = 0;
    foreach (seq_of_epoch[n]) seq_of_epoch[n] = 0;
    for (int n = 0; n < ENTRIES; n++) free_entries.push_back(n);
    rst_n = 1'b0;
    walk_req_valid = 1'b0;
    walk_req = '0;
    beat_valid = 1'b0;
    beat = '0;
    inv_valid = 1'b0;
    inv = '0;
    rd_ready = 1'b0;
    ready_percent = 80;
    latency_min = 1;
    latency_max = 30;
    offer_percent = 70;
    beat_percent = 75;
    ar_count = 0;
    line_count = 0;
    memory = new();
    model = new(memory);

    // WALK WORKLOAD MEASUREMENT ONLY
    if ($test$plusargs("measure")) begin
      build_workload();
      $display("walker_pool: workload of %0d words of page tables", memory.words.size());
      request_after_reset = 1'b0;
      reset_cycles = 4;
      wait_cycles(8);
      measure_workload();
      $display("walker_pool: walk caches %0d line hits, %0d G-stage hits, %0d lines and %0d G-stage entries filled",
               pwc_hits, gtlb_hits, pwc_fills, gtlb_fills);
      check(walks_done > 0, "no walk completed");
      $display("walker_pool: %0d passed, %0d failed", passed, failed);
      if (failed != 0) $error("walker_pool: %0d checks failed", failed);
      $finish;
    end

    build_world();
    $display("walker_pool: %0d contexts, %0d targets, %0d words of page tables", contexts.size(),
             targets.size(), memory.words.size());

    // RESET, THEN A REQUEST IN THE FIRST CYCLE
    offer_random(1);
    request_after_reset = 1'b1;
    reset_cycles = 4;
    wait_cycles(8);
    wait_drain();

    // RANDOM WALKS WITH UNRELATED FENCES
    offer_random(1500);
    while (offer_queue.size() > 0) begin
      wait_cycles($urandom_range(20, 80));
      if (actions.size() == 0) begin
        automatic action_t action;
        action.fence = random_fence(targets[$urandom_range(0, targets.size() - 1)]);
        if ($urandom_range(0, 3) == 0) action.fence.has_addr = 1'b0;
        if ($urandom_range(0, 5) == 0) action.fence.kind = FENCE_HFENCE_GVMA;
        action.addr  = {};
        action.value = {};
        actions.push_back(action);
      end
    end
    wait_drain();
    $display("walker_pool: random walks done at cycle %0d", cycle);

    // FAST MEMORY, FULL AR BANDWIDTH
    ready_percent = 100;
    latency_min = 1;
    latency_max = 3;
    offer_percent = 100;
    offer_random(400);
    wait_drain();

    // WALK CACHE LINES AND G-STAGE CHANGES
    foreach (line_contexts[n]) line_case(line_contexts[n]);
    foreach (g_contexts[n]) g_case(g_contexts[n]);
    $display("walker_pool: directed walk cache cases done at cycle %0d", cycle);

    // FAULT POSITIONS AND RESTARTS BY REGION
    begin
      int position_contexts[$];
      position_contexts = {add_context(1'b0, MODE_SV39, MODE_BARE, -1),
                           add_context(1'b0, MODE_SV48, MODE_BARE, -1),
                           add_context(1'b1, MODE_SV39, MODE_BARE, -1),
                           add_context(1'b1, MODE_SV48, MODE_BARE, -1),
                           add_context(1'b1, MODE_BARE, MODE_SV39, -1),
                           add_context(1'b1, MODE_BARE, MODE_SV48, -1),
                           add_context(1'b1, MODE_SV39, MODE_SV39, -1),
                           add_context(1'b1, MODE_SV39, MODE_SV48, -1),
                           add_context(1'b1, MODE_SV48, MODE_SV39, -1),
                           add_context(1'b1, MODE_SV48, MODE_SV48, -1)};
      foreach (position_contexts[n]) position_case(position_contexts[n]);
      check(position_cases == position_contexts.size(), "fault position cases missing");
    end
    for (int v = 0; v < 2; v++) begin
      for (int in_region = 0; in_region < 2; in_region++) region_case(1'(v), 1'b0, 1'(in_region));
    end
    for (int in_region = 0; in_region < 2; in_region++) region_case(1'b1, 1'b1, 1'(in_region));
    check(region_cases == 6, "restart by region cases missing");
    check(global_final_checks > 0, "no final G-stage fault under a global first-stage leaf");
    $display("walker_pool: %0d fault positions checked, %0d under a global first-stage leaf, restart by region cases done at cycle %0d",
             position_checks, global_final_checks, cycle);

    // WALK CACHES UNDER DENSE UNRELATED BROADCASTS
    dense_case(1'b0);
    dense_case(1'b1);
    line_sweep();
    g_sweep();
    $display("walker_pool: dense broadcast cases and %0d fill sweep rounds done at cycle %0d", sweep_rounds,
             cycle);

    // ASID FENCES WITHOUT ADDRESS UNDER ONE WALK
    for (int v = 0; v < 2; v++) begin
      for (int kind = 0; kind < 4; kind++) stream_case(1'(v), kind);
    end
    for (int has_addr = 0; has_addr < 2; has_addr++) bare_stream_case(1'(has_addr));

    // PAGE-TABLE CHANGES UNDER WALKS IN FLIGHT
    ready_percent = 70;
    latency_min = 5;
    latency_max = 40;
    offer_percent = 80;
    offer_random(1200);
    while (offer_queue.size() > 0) begin
      @(posedge clk);
      if (actions.size() == 0 && outstanding.size() > 0) begin
        automatic int      keys[$];
        automatic action_t action;
        foreach (outstanding[entry]) keys.push_back(entry);
        keys.shuffle();
        // Besides random changes, a walk that is reading its final G-stage
        // PTEs, and so holds its first-stage leaf, gets its leaf changed.
        if ($urandom_range(0, 19) != 0) begin
          if ($urandom_range(0, 3) == 0) begin
            foreach (keys[n]) begin
              if (reading_final_g(outstanding[keys[n]].target)) begin
                if (make_change(outstanding[keys[n]].target, 0, action)) begin
                  actions.push_back(action);
                  held_leaf_changes++;
                end
                break;
              end
            end
          end
        end else if (make_change(outstanding[keys[0]].target, -1, action)) begin
          actions.push_back(action);
        end
      end
    end
    wait_drain();
    $display("walker_pool: changes done at cycle %0d, %0d answers changed in flight, %0d leaves changed under final G-stage reads",
             cycle, changed_in_flight, held_leaf_changes);

    // UNRELATED ADDRESS FENCES IN A LOOP
    ready_percent = 90;
    latency_min = 10;
    latency_max = 30;
    offer_percent = 100;
    offer_starve = 1'b1;
    foreach (starve_targets[n]) offer_queue.push_back(starve_targets[n]);
    while (offer_queue.size() > 0 || outstanding.size() > 0) begin
      if (actions.size() == 0) unrelated_fence($urandom_range(0, 1));
      @(posedge clk);
    end
    offer_starve = 1'b0;
    wait_drain();
    $display("walker_pool: starvation loop done at cycle %0d, worst walk %0d cycles", cycle,
             starve_worst);

    // RESET IN MID-WALK, THEN A REQUEST IN THE FIRST CYCLE
    ready_percent = 80;
    latency_min = 1;
    latency_max = 30;
    offer_percent = 80;
    for (int round = 0; round < 8; round++) begin
      offer_random(60);
      wait_cycles($urandom_range(50, 400));
      if (round % 2 == 0 && actions.size() == 0) begin
        automatic action_t action;
        action.fence = random_fence(targets[$urandom_range(0, targets.size() - 1)]);
        action.addr  = {};
        action.value = {};
        actions.push_back(action);
      end
      request_after_reset = (round % 4 != 3);
      reset_cycles = $urandom_range(1, 5);
      resets_done++;
      wait_cycles(8);
    end
    wait_drain();

    // COVERAGE OF THE RESULTS
    foreach (injected[kind]) $display("walker_pool: injected %s %0d", kind, injected[kind]);
    foreach (seen[kind]) $display("walker_pool: seen %s %0d", kind, seen[kind]);
    check(seen.exists("page fault"), "no first-stage page fault seen");
    check(seen.exists("guest fault implicit"), "no implicit guest-page fault seen");
    check(seen.exists("guest fault final"), "no final guest-page fault seen");
    check(seen.exists("access fault"), "no access fault on a first-stage or implicit read seen");
    check(seen.exists("access fault final G"), "no access fault on a final G-stage read seen");
    check(seen.exists("level 0 guest 1"), "no guest 2 MiB page over host 4 KiB seen");
    check(seen.exists("level 1 guest 2"), "no guest 1 GiB page over host 2 MiB seen");
    check(seen.exists("level 3 guest 3"), "no 512 GiB page seen");
    check(seen.exists("global"), "no global translation seen");
    check(seen.exists("s1 clean"), "no first-stage clean writable page seen");
    check(seen.exists("g clean"), "no G-stage clean writable page seen");
    for (int v = 0; v < 2; v++) begin
      for (int s1 = 0; s1 < 3; s1++) begin
        for (int g = 0; g < 3; g++) begin
          if (v == 1 || g == 0) begin
            check(seen.exists($sformatf("v%0d s1 %0d g %0d", v, s1, g)),
                  $sformatf("mode mix v%0d s1 %0d g %0d not walked", v, s1, g));
          end
        end
      end
    end
    for (int level = 0; level < 4; level++) begin
      check(seen.exists($sformatf("position fault %0d at level %0d", FAULT_PAGE, level))
            && seen.exists($sformatf("position fault %0d at level %0d G stage", FAULT_GUEST_PAGE,
                                     level))
            && seen.exists($sformatf("position fault %0d at level %0d", FAULT_ACCESS, level))
            && seen.exists($sformatf("position fault %0d at level %0d G stage", FAULT_ACCESS,
                                     level)),
            $sformatf("a fault kind of either stage not placed at level %0d", level));
    end
    check(changed_in_flight > 0, "no walk in flight saw its page tables change");
    check(held_leaf_changes > 0, "no leaf changed under a walk in its final G-stage translation");
    check(starve_done == starve_targets.size(), "starvation walks missing");
    check(resets_done > 0, "no reset in mid-walk");
    check(line_cases == line_contexts.size(), "walk cache line cases missing");
    check(g_cases == g_contexts.size(), "G-stage change cases missing");
    check(dense_cases == 2, "dense broadcast cases missing");
    check(stream_cases == 8, "ASID fence stream cases missing");
    check(bare_stream_cases == 2, "Bare VS stream cases missing");
    check(line_count > 0 && pwc_hits > 0 && pwc_fills > 0, "walk cache never filled or hit");
    check(gtlb_hits > 0 && gtlb_fills > 0, "G-stage TLB never filled or hit");
    $display("walker_pool: %0d reads, %0d of them lines, walk caches %0d line hits, %0d G-stage hits, %0d lines and %0d G-stage entries filled",
             ar_count, line_count, pwc_hits, gtlb_hits, pwc_fills, gtlb_fills);
    $display("walker_pool: %0d walks, %0d fences, %0d resets, %0d cycles", walks_done, fences_sent,
             resets_done, cycle);
    $display("walker_pool: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("walker_pool: %0d checks failed", failed);
    $finish;
  end

endmodule
