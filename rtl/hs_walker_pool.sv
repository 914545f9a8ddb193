// Walk contexts sharing one step pipeline, with their memory reads and invalidation snoop.
module hs_walker_pool
  import hs_pkg::*;
  import hs_walk_pkg::*;
#(
    // The count defaults to the package's full size under the same name.
    /* verilator lint_off VARHIDDEN */
    parameter  int unsigned NUM_WALKERS  = hs_pkg::NUM_WALKERS,
    /* verilator lint_on VARHIDDEN */
    parameter  int unsigned PWC_ENTRIES  = 64,
    parameter  int unsigned GTLB_ENTRIES = 128,
    localparam int unsigned INDEX_W      = (NUM_WALKERS > 1) ? $clog2(NUM_WALKERS) : 1,
    localparam int unsigned LINE_INDEX_W = (PWC_ENTRIES > 1) ? $clog2(PWC_ENTRIES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // WALK REQUESTS
    input  logic       i_walk_req_valid,
    output logic       o_walk_req_ready,
    input  walk_req_t  i_walk_req,
    output logic       o_walk_done_valid,
    output walk_done_t o_walk_done,

    // MEMORY READS
    output logic     o_rd_valid,
    input  logic     i_rd_ready,
    output rd_req_t  o_rd,
    input  logic     i_beat_valid,
    input  rd_beat_t i_beat,

    // INVALIDATION
    input  logic i_inv_valid,
    input  inv_t i_inv,
    output logic o_inv_ack
);

  // CONTEXTS
  status_e     [NUM_WALKERS-1:0]             status_r;
  status_e     [NUM_WALKERS-1:0]             status_nxt;
  walk_state_t [NUM_WALKERS-1:0]             state_r;
  pte_beat_t   [NUM_WALKERS-1:0]             beat_r;
  logic        [NUM_WALKERS-1:0]             overtaken_r;
  logic        [NUM_WALKERS-1:0]             pend_any_r;
  logic        [NUM_WALKERS-1:0]             pend_asid_r;
  logic        [NUM_WALKERS-1:0]             pend_space_r;  // ASID fence to judge at the leaf
  logic        [NUM_WALKERS-1:0]             from_cache_r;  // beat_r holds a walk cache PTE
  logic        [NUM_WALKERS-1:0]             rd_line_r;  // the read is a line burst
  logic        [NUM_WALKERS-1:0][SLOT_W-1:0] beat_count_r;
  logic        [NUM_WALKERS-1:0]             fill_ok_r;  // no error beat since the read was issued

  logic        [NUM_WALKERS-1:0]             idle;
  logic        [NUM_WALKERS-1:0]             ready;
  logic        [NUM_WALKERS-1:0]             issue;
  logic        [NUM_WALKERS-1:0]             waiting;

  for (genvar k = 0; k < NUM_WALKERS; k++) begin : g_status
    assign idle[k] = (status_r[k] == STATUS_IDLE);
    assign ready[k] = (status_r[k] == STATUS_READY);
    assign issue[k] = (status_r[k] == STATUS_ISSUE);
    assign waiting[k] = (status_r[k] == STATUS_WAIT);
  end

  // DISPATCH
  logic                      dispatch;
  logic        [INDEX_W-1:0] dispatch_index;
  walk_state_t               dispatch_state;

  logic                      idle_any;

  hs_first_index #(
      .WIDTH(NUM_WALKERS)
  ) u_dispatch (
      .i_bits (idle),
      .o_index(dispatch_index),
      .o_any  (idle_any)
  );

  always_comb begin
    dispatch_state       = '0;
    dispatch_state.entry = i_walk_req.entry;
    dispatch_state.vpn   = i_walk_req.vpn;
    dispatch_state.ctx   = ctx_normalize(i_walk_req.ctx);
    dispatch_state.phase = PHASE_START;
  end

  assign o_walk_req_ready = idle_any;  // the tracker's valid is low in reset
  // Reset holds every status at idle, so the state written here in a reset
  // cycle is never used. This keeps the reset input off the state enables.
  assign dispatch = i_walk_req_valid && idle_any;

  // STEP PIPELINE
  // Pick: a ready context is chosen and its state registered. Check: the PTE
  // is checked and the next read or the result computed. Look: the walk
  // caches compare their tags with the next read. Write back: the context is
  // updated, unless a fence overtook it, and a walk cache hit is taken.
  //
  // The pick is chosen a cycle ahead from the contexts that will be ready,
  // so the state and beat selects run from the grant register. A context
  // asks in the cycle its last beat arrives or its walk cache PTE is on the
  // way, so neither waits a cycle longer for the pick.
  logic                   pick_valid;
  logic [NUM_WALKERS-1:0] pick_grant;
  logic [    INDEX_W-1:0] pick_index;
  logic [NUM_WALKERS-1:0] pick_request;

  for (genvar k = 0; k < NUM_WALKERS; k++) begin : g_pick_request
    assign pick_request[k] = ready[k] || (status_r[k] == STATUS_CACHE)
                          || (waiting[k] && i_beat_valid && i_beat.last
                           && (i_beat.id == AXI_ID_W'(k)));
  end

  hs_walk_arbiter #(
      .N         (NUM_WALKERS),
      .REGISTERED(1'b1)
  ) u_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(pick_request),
      .i_advance(1'b1),
      .o_valid  (pick_valid),
      .o_grant  (pick_grant),
      .o_index  (pick_index)
  );

  logic                      check_valid_r;
  logic        [INDEX_W-1:0] check_index_r;
  walk_state_t               check_state_r;
  pte_beat_t                 check_beat_r;
  logic                      check_from_cache_r;
  step_out_t                 check_step;

  // A walk cache PTE that arrives in the cycle its context is picked goes
  // straight to the check stage.
  logic                      cache_valid_r2;
  logic        [INDEX_W-1:0] cache_index_r2;
  logic        [   XLEN-1:0] cache_pte;
  logic                      pick_cached;
  walk_state_t               pick_state;
  pte_beat_t                 pick_beat;
  logic                      pick_from_cache;

  assign pick_cached = cache_valid_r2 && pick_grant[cache_index_r2];

  // one-hot selects
  always_comb begin
    pick_state      = '0;
    pick_beat       = '0;
    pick_from_cache = 1'b0;
    for (int k = 0; k < NUM_WALKERS; k++) begin
      pick_state      = pick_state | (state_r[k] & {$bits(walk_state_t){pick_grant[k]}});
      pick_beat       = pick_beat | (beat_r[k] & {$bits(pte_beat_t){pick_grant[k]}});
      pick_from_cache = pick_from_cache | (from_cache_r[k] & pick_grant[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r <= 1'b0;
    end else begin
      check_valid_r <= pick_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_valid) begin
      check_index_r <= pick_index;
      check_state_r <= pick_state;
      if (pick_cached) begin
        check_beat_r.data  <= cache_pte;
        check_beat_r.error <= 1'b0;
        check_from_cache_r <= 1'b1;
      end else begin
        check_beat_r       <= pick_beat;
        check_from_cache_r <= pick_from_cache;
      end
    end
  end

  hs_walk_step u_step (
      .i_state(check_state_r),
      .i_beat (check_beat_r),
      .o_step (check_step)
  );

  logic                    look_valid_r;
  logic      [INDEX_W-1:0] look_index_r;
  step_out_t               look_step_r;
  logic                    look_from_cache_r;
  logic                    wb_valid_r;
  logic      [INDEX_W-1:0] wb_index_r;
  step_out_t               wb_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_valid_r <= 1'b0;
      wb_valid_r   <= 1'b0;
    end else begin
      look_valid_r <= check_valid_r;
      wb_valid_r   <= look_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (check_valid_r) begin
      look_index_r      <= check_index_r;
      look_step_r       <= check_step;
      look_from_cache_r <= check_from_cache_r;
    end
    if (look_valid_r) begin
      wb_index_r <= look_index_r;
      wb_step_r  <= look_step_r;
    end
  end

  // SNOOP
  logic [NUM_WALKERS-1:0] snoop_overtake;
  logic [NUM_WALKERS-1:0] snoop_pend_any;
  logic [NUM_WALKERS-1:0] snoop_pend_asid;
  logic [NUM_WALKERS-1:0] snoop_pend_space;

  for (genvar k = 0; k < NUM_WALKERS; k++) begin : g_snoop
    hs_walk_snoop u_snoop (
        .i_inv_valid    (i_inv_valid),
        .i_fence        (i_inv.fence),
        .i_busy         (!idle[k]),
        .i_v            (state_r[k].ctx.v),
        .i_s1_mode      (state_r[k].ctx.s1_mode),
        .i_asid         (state_r[k].ctx.asid),
        .i_vmid         (state_r[k].ctx.vmid),
        .i_vpn          (state_r[k].vpn),
        .i_phase        (state_r[k].phase),
        .i_s1_level     (state_r[k].s1_level),
        .i_s1_leaf      (state_r[k].s1_leaf),
        .i_s1_leaf_level(state_r[k].s1_leaf_level),
        .i_is_global    (state_r[k].is_global),
        .o_overtake     (snoop_overtake[k]),
        .o_pend_any     (snoop_pend_any[k]),
        .o_pend_asid    (snoop_pend_asid[k]),
        .o_pend_space   (snoop_pend_space[k])
    );
  end

  // WRITE BACK
  // A fence in the write-back cycle itself is judged here against the state
  // before the step, which is what the snoop of every other context sees.
  logic        wb_pend_any;
  logic        wb_pend_asid;
  logic        wb_pend_space;
  logic        wb_overtaken;
  logic        wb_finish;
  walk_state_t restart_state;

  assign wb_pend_any = pend_any_r[wb_index_r] || snoop_pend_any[wb_index_r];
  assign wb_pend_asid = pend_asid_r[wb_index_r] || snoop_pend_asid[wb_index_r];
  assign wb_pend_space = pend_space_r[wb_index_r] || snoop_pend_space[wb_index_r];
  assign wb_overtaken = overtaken_r[wb_index_r] || snoop_overtake[wb_index_r]
                     || (wb_step_r.stops && (wb_pend_any
                      || (wb_pend_asid && !wb_step_r.s1_global_leaf)))
                     || (wb_step_r.settles && wb_pend_space && !wb_step_r.s1_global_leaf);
  assign wb_finish = wb_valid_r && !wb_overtaken && wb_step_r.finish;

  // The global bit is cleared too, so that the snoop of a restarted walk does
  // not trust a pointer read before the fence that restarted it.
  always_comb begin
    restart_state           = wb_step_r.state;
    restart_state.phase     = PHASE_START;
    restart_state.s1_leaf   = 1'b0;
    restart_state.is_global = 1'b0;
  end

  // The walk cache decisions are prepared in the look cycle from the fences
  // seen so far and are not cancelled by a later broadcast, which keeps the
  // snoop off the walk cache paths. A step overtaken in the look or
  // write-back cycle still reads the cache or allocates a line, but the next
  // cycle finds its context back in the ready state, so its cached PTE is
  // dropped and its line released. The G-stage TLB judges a broadcast in
  // its fill cycle, and the VS-stage walk cache judges every broadcast that
  // lands while a line is filled.
  logic look_held;
  logic wb_quiet_r;
  logic wb_fill_r;

  assign look_held = overtaken_r[look_index_r]
                  || (look_step_r.stops && (pend_any_r[look_index_r]
                    || (pend_asid_r[look_index_r] && !look_step_r.s1_global_leaf)))
                  || (look_step_r.settles && pend_space_r[look_index_r]
                   && !look_step_r.s1_global_leaf);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_quiet_r <= 1'b0;
      wb_fill_r  <= 1'b0;
    end else begin
      wb_quiet_r <= look_valid_r && !look_held && look_step_r.read;
      wb_fill_r  <= look_valid_r && !look_held && look_step_r.g_entry && !look_from_cache_r;
    end
  end

  // WALK CACHE LOOKUP
  // The next read of a step is compared in the look cycle and looked up in
  // the write-back cycle. A VS-stage PTE is looked up by its guest physical
  // address before its G-stage translation, so a hit skips both. The G-stage
  // TLB is looked up when a G-stage translation starts, and a hit resumes
  // the G-stage walk at the entry's level. The RAM is read in the next
  // cycle, and the PTE reaches the context one cycle later, as a beat would.
  pwc_key_t                 look_pwc_key;
  logic        [SLOT_W-1:0] look_pwc_slot;
  gtlb_key_t                look_gtlb_key;
  walk_state_t              wb_next;
  logic                     g_start;
  pwc_key_t                 pwc_key;
  logic        [SLOT_W-1:0] pwc_slot;
  logic                     pwc_line_hit;
  logic                     pwc_line_busy;
  logic                     pwc_slot_hit;
  logic        [  XLEN-1:0] pwc_pte;
  logic                     gtlb_hit;
  level_e                   gtlb_hit_level;
  logic        [  XLEN-1:0] gtlb_pte;
  logic                     pwc_take;
  logic                     gtlb_take;
  logic                     cache_take;
  logic                     wb_line;
  walk_state_t              cached_state;

  always_comb begin
    look_pwc_key.v = look_step_r.state.ctx.v;
    look_pwc_key.vmid = look_step_r.state.ctx.vmid;
    look_pwc_key.asid = look_step_r.state.ctx.asid;
    look_pwc_key.level = look_step_r.state.s1_level;
    look_pwc_key.line = look_step_r.state.s1_addr[GPA_W-1:LINE_OFFSET_W];
    look_pwc_slot = look_step_r.state.s1_addr[LINE_OFFSET_W-1:PTE_OFFSET_W];
    look_gtlb_key.vmid = look_step_r.state.ctx.vmid;
    look_gtlb_key.gpn = look_step_r.state.g_final ? look_step_r.state.gpn[VPN_W-1:0]
                      : look_step_r.state.s1_addr[PAGE_OFFSET_W+:VPN_W];
  end

  assign wb_next = wb_step_r.state;
  assign g_start = (wb_next.phase == PHASE_G) && (wb_next.g_level == mode_top_level(
      wb_next.ctx.g_mode
  ));

  always_comb begin
    pwc_key.v = wb_next.ctx.v;
    pwc_key.vmid = wb_next.ctx.vmid;
    pwc_key.asid = wb_next.ctx.asid;
    pwc_key.level = wb_next.s1_level;
    pwc_key.line = wb_next.s1_addr[GPA_W-1:LINE_OFFSET_W];
    pwc_slot = wb_next.s1_addr[LINE_OFFSET_W-1:PTE_OFFSET_W];
  end

  assign pwc_take   = wb_quiet_r && pwc_slot_hit
                   && ((wb_next.phase == PHASE_S1) || (g_start && !wb_next.g_final));
  assign gtlb_take = wb_quiet_r && g_start && gtlb_hit && !pwc_take;
  assign cache_take = pwc_take || gtlb_take;

  // A VS-stage read above the last level fetches the whole line when the
  // line is neither cached nor being filled, and allocates it at once. A
  // cached line whose slot is a leaf or invalid is read one PTE at a time.
  // A walk cache hit in this phase implies a line hit, so a taken step
  // never allocates.
  logic                    pwc_alloc;
  logic                    pwc_alloc_ok;
  logic [LINE_INDEX_W-1:0] pwc_alloc_line;
  logic                    alloc_valid_r;
  logic [     INDEX_W-1:0] alloc_index_r;
  logic                    pwc_release;

  assign pwc_alloc = wb_quiet_r && (wb_next.phase == PHASE_S1)
                  && (wb_next.s1_level != LEVEL_4K) && !pwc_line_hit && !pwc_line_busy;
  assign wb_line = pwc_alloc && pwc_alloc_ok;

  always_comb begin
    cached_state = wb_next;
    if (pwc_take) begin
      cached_state.phase = PHASE_S1;
    end else begin
      cached_state.g_level = gtlb_hit_level;
    end
  end

  logic               cache_valid_r1;
  logic [INDEX_W-1:0] cache_index_r1;
  logic               cache_pwc_r1;
  logic               cache_pwc_r2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cache_valid_r1 <= 1'b0;
      cache_valid_r2 <= 1'b0;
      alloc_valid_r  <= 1'b0;
    end else begin
      cache_valid_r1 <= cache_take;
      cache_valid_r2 <= cache_valid_r1 && (status_r[cache_index_r1] == STATUS_CACHE);
      alloc_valid_r  <= wb_line;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cache_take) begin
      cache_index_r1 <= wb_index_r;
      cache_pwc_r1   <= pwc_take;
    end
    if (cache_valid_r1) begin
      cache_index_r2 <= cache_index_r1;
      cache_pwc_r2   <= cache_pwc_r1;
    end
    if (wb_line) begin
      alloc_index_r <= wb_index_r;
    end
  end

  assign pwc_release = alloc_valid_r && (status_r[alloc_index_r] != STATUS_ISSUE);

  assign cache_pte   = cache_pwc_r2 ? pwc_pte : gtlb_pte;

  // G-STAGE TLB FILL
  // Only a G-stage PTE read from memory that passed its checks is filled.
  // Every HFENCE.GVMA of the walk's VMID overtakes the walk, so a walk that
  // was not overtaken since its read was issued saw no broadcast that covers
  // the PTE. The overtake mark holds the broadcasts up to the look cycle.
  logic gtlb_fill;

  assign gtlb_fill = wb_fill_r && !overtaken_r[wb_index_r];

  hs_gtlb #(
      .ENTRIES(GTLB_ENTRIES)
  ) u_gtlb (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_lookup_key(look_gtlb_key),
      .o_hit       (gtlb_hit),
      .o_hit_level (gtlb_hit_level),
      .i_read      (gtlb_take),
      .o_read_pte  (gtlb_pte),
      .i_fill      (gtlb_fill),
      .i_fill_key  ({wb_next.ctx.vmid, wb_step_r.g_gpn}),
      .i_fill_level(wb_step_r.g_level),
      .i_fill_leaf (wb_step_r.g_leaf),
      .i_fill_pte  (wb_step_r.pte),
      .i_inv_valid (i_inv_valid),
      .i_fence     (i_inv.fence)
  );

  // WALK CACHE FILL
  // Beats of a line are registered and written one a cycle. The line becomes
  // valid with its last beat when no beat failed and no broadcast that
  // covers the line came while it was filled, which the walk cache tracks by
  // line.
  logic [NUM_WALKERS-1:0]                   beat_match;
  logic [    INDEX_W-1:0]                   beat_index;
  logic                                     beat_line;
  logic                                     fill_beat_valid_r;
  logic [    INDEX_W-1:0]                   fill_beat_index_r;
  logic [     SLOT_W-1:0]                   fill_beat_count_r;
  logic [       XLEN-1:0]                   fill_beat_pte_r;
  logic                                     fill_beat_last_r;
  logic                                     fill_beat_ok_r;
  logic [NUM_WALKERS-1:0][LINE_INDEX_W-1:0] fill_line_r;

  hs_onehot_index #(
      .WIDTH(NUM_WALKERS)
  ) u_beat_index (
      .i_one_hot(beat_match),
      .o_index  (beat_index)
  );

  assign beat_line = |(beat_match & rd_line_r & waiting);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_beat_valid_r <= 1'b0;
    end else begin
      fill_beat_valid_r <= beat_line;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_line) begin
      fill_beat_index_r <= beat_index;
      fill_beat_count_r <= beat_count_r[beat_index];
      fill_beat_pte_r   <= i_beat.data;
      fill_beat_last_r  <= i_beat.last;
      fill_beat_ok_r    <= fill_ok_r[beat_index] && !i_beat.error;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wb_line) begin
      fill_line_r[wb_index_r] <= pwc_alloc_line;
    end
  end

  hs_pwc #(
      .ENTRIES(PWC_ENTRIES)
  ) u_pwc (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_lookup_key  (look_pwc_key),
      .i_lookup_slot (look_pwc_slot),
      .o_line_hit    (pwc_line_hit),
      .o_line_busy   (pwc_line_busy),
      .o_slot_hit    (pwc_slot_hit),
      .i_read        (pwc_take),
      .i_read_slot   (pwc_slot),
      .o_read_pte    (pwc_pte),
      .i_alloc       (pwc_alloc),
      .i_alloc_key   (pwc_key),
      .o_alloc_ok    (pwc_alloc_ok),
      .o_alloc_line  (pwc_alloc_line),
      .i_release     (pwc_release),
      .i_write       (fill_beat_valid_r),
      .i_write_line  (fill_line_r[fill_beat_index_r]),
      .i_write_slot  (fill_beat_count_r),
      .i_write_pte   (fill_beat_pte_r),
      .i_write_last  (fill_beat_last_r),
      .i_write_commit(fill_beat_ok_r),
      .i_inv_valid   (i_inv_valid),
      .i_fence       (i_inv.fence)
  );

  // READ ISSUE
  logic                  issue_valid;
  logic    [INDEX_W-1:0] issue_index;
  logic                  issue_load;
  logic                  rd_valid_r;
  rd_req_t               rd_r;

  hs_walk_arbiter #(
      .N(NUM_WALKERS)
  ) u_issue (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(issue),
      .i_advance(issue_load),
      .o_valid  (issue_valid),
      // The read issue uses the index only.
      /* verilator lint_off PINCONNECTEMPTY */
      .o_grant  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_index  (issue_index)
  );

  logic [AXI_ID_W-1:0] issue_id;

  if (INDEX_W < AXI_ID_W) begin : g_id_pad
    assign issue_id = {{(AXI_ID_W - INDEX_W) {1'b0}}, issue_index};
  end else begin : g_id_full
    assign issue_id = issue_index;
  end

  assign issue_load = issue_valid && (!rd_valid_r || i_rd_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else if (!rd_valid_r || i_rd_ready) begin
      rd_valid_r <= issue_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_load) begin
      rd_r.id   <= issue_id;
      rd_r.line <= rd_line_r[issue_index];
      if (rd_line_r[issue_index]) begin
        rd_r.addr <= {state_r[issue_index].rd_addr[PA_W-1:LINE_OFFSET_W], {LINE_OFFSET_W{1'b0}}};
      end else begin
        rd_r.addr <= state_r[issue_index].rd_addr;
      end
    end
  end

  assign o_rd_valid = i_rst_n && rd_valid_r;
  assign o_rd       = rd_r;

  // CONTEXT UPDATE
  for (genvar k = 0; k < NUM_WALKERS; k++) begin : g_context
    logic dispatch_here;
    logic pick_here;
    logic wb_here;
    logic issue_here;
    logic beat_here;
    logic cache_here;
    logic slot_beat;
    logic overtaken_here;  // wb_overtaken from this context's own snoop

    assign dispatch_here = dispatch && (dispatch_index == INDEX_W'(k));
    assign pick_here = pick_valid && (pick_index == INDEX_W'(k));
    assign wb_here = wb_valid_r && (wb_index_r == INDEX_W'(k));
    assign issue_here = issue_load && (issue_index == INDEX_W'(k));
    assign beat_here = i_beat_valid && (i_beat.id == AXI_ID_W'(k));
    assign cache_here = cache_valid_r2 && (cache_index_r2 == INDEX_W'(k));
    assign beat_match[k] = beat_here;
    assign slot_beat     = !rd_line_r[k]
                        || (beat_count_r[k] == state_r[k].rd_addr[LINE_OFFSET_W-1:PTE_OFFSET_W]);

    // The write-back context's own snoop decides its restart, which keeps the
    // context select off the path from the broadcast.
    assign overtaken_here = overtaken_r[k] || snoop_overtake[k]
                         || (wb_step_r.stops
                          && (pend_any_r[k] || snoop_pend_any[k]
                           || ((pend_asid_r[k] || snoop_pend_asid[k])
                            && !wb_step_r.s1_global_leaf)))
                         || (wb_step_r.settles && (pend_space_r[k] || snoop_pend_space[k])
                          && !wb_step_r.s1_global_leaf);

    always_comb begin
      status_nxt[k] = status_r[k];
      case (status_r[k])
        STATUS_IDLE: begin
          if (dispatch_here) begin
            status_nxt[k] = STATUS_READY;
          end
        end
        STATUS_READY: begin
          if (pick_here) begin
            status_nxt[k] = STATUS_PIPE;
          end
        end
        STATUS_PIPE: begin
          if (wb_here) begin
            if (overtaken_here) begin
              status_nxt[k] = STATUS_READY;
            end else if (wb_step_r.finish) begin
              status_nxt[k] = STATUS_IDLE;
            end else if (cache_take) begin
              status_nxt[k] = STATUS_CACHE;
            end else begin
              status_nxt[k] = STATUS_ISSUE;
            end
          end
        end
        STATUS_ISSUE: begin
          if (issue_here) begin
            status_nxt[k] = STATUS_WAIT;
          end
        end
        STATUS_WAIT: begin
          if (beat_here && i_beat.last) begin
            status_nxt[k] = STATUS_READY;
          end
        end
        STATUS_CACHE: begin
          status_nxt[k] = STATUS_READY;
        end
        default: begin
          status_nxt[k] = STATUS_IDLE;
        end
      endcase
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        status_r[k]    <= STATUS_IDLE;
        overtaken_r[k] <= 1'b0;
        pend_any_r[k]  <= 1'b0;
        pend_asid_r[k] <= 1'b0;
        pend_space_r[k] <= 1'b0;
        beat_count_r[k] <= '0;
        fill_ok_r[k]    <= 1'b0;
      end else begin
        status_r[k] <= status_nxt[k];
        if (issue_here) begin
          beat_count_r[k] <= '0;
          fill_ok_r[k]    <= 1'b1;
        end else begin
          if (beat_here && (status_r[k] == STATUS_WAIT)) begin
            beat_count_r[k] <= beat_count_r[k] + 1'b1;
          end
          if (beat_here && i_beat.error) begin
            fill_ok_r[k] <= 1'b0;
          end
        end
        if (dispatch_here || wb_here) begin
          overtaken_r[k] <= 1'b0;
          pend_any_r[k]  <= 1'b0;
          pend_asid_r[k] <= 1'b0;
        end else begin
          overtaken_r[k] <= overtaken_r[k] || snoop_overtake[k];
          pend_any_r[k]  <= pend_any_r[k] || snoop_pend_any[k];
          pend_asid_r[k] <= pend_asid_r[k] || snoop_pend_asid[k];
        end

        // An ASID fence mark lasts until the step that settles the walk,
        // because the pointers read before the fence are what it covers.
        if (dispatch_here || (wb_here && (overtaken_here || wb_step_r.settles))) begin
          pend_space_r[k] <= 1'b0;
        end else begin
          pend_space_r[k] <= pend_space_r[k] || snoop_pend_space[k];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (dispatch_here) begin
        state_r[k] <= dispatch_state;
      end else if (wb_here) begin
        if (overtaken_here) begin
          state_r[k] <= restart_state;
        end else if (cache_take) begin
          state_r[k] <= cached_state;
        end else begin
          state_r[k] <= wb_next;
        end
        rd_line_r[k] <= wb_line;
      end
    end

    // An error on any beat of a line faults the walk.
    always_ff @(posedge i_clk) begin
      if (beat_here && (status_r[k] == STATUS_WAIT)) begin
        if (slot_beat) begin
          beat_r[k].data <= i_beat.data;
        end
        beat_r[k].error <= i_beat.error || ((beat_count_r[k] != '0) && beat_r[k].error);
        from_cache_r[k] <= 1'b0;
      end else if (cache_here) begin
        beat_r[k].data  <= cache_pte;
        beat_r[k].error <= 1'b0;
        from_cache_r[k] <= 1'b1;
      end
    end
  end

  // WALK DONE AND EPOCH
  logic       [EPOCH_W-1:0] epoch_r;
  logic       [EPOCH_W-1:0] epoch_nxt;
  logic                     done_valid_r;
  walk_done_t               done_r;
  logic                     inv_ack_r;

  assign epoch_nxt = i_inv_valid ? i_inv.epoch : epoch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r      <= '0;
      done_valid_r <= 1'b0;
      inv_ack_r    <= 1'b0;
    end else begin
      epoch_r      <= epoch_nxt;
      done_valid_r <= wb_finish;
      inv_ack_r    <= i_inv_valid;
    end
  end

  // The answer is loaded by every finishing step and marked valid only when
  // no fence overtook it, which keeps the snoop off the load enable.
  always_ff @(posedge i_clk) begin
    if (wb_valid_r && wb_step_r.finish) begin
      done_r.entry  <= wb_step_r.state.entry;
      done_r.epoch  <= epoch_nxt;
      done_r.result <= wb_step_r.result;
    end
  end

  assign o_walk_done_valid = i_rst_n && done_valid_r;
  assign o_walk_done       = done_r;
  assign o_inv_ack         = i_rst_n && inv_ack_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NUM_WALKERS-1:0] outstanding_r;
  logic [NUM_WALKERS-1:0] owed_r;

  for (genvar k = 0; k < NUM_WALKERS; k++) begin : g_check
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        outstanding_r[k] <= 1'b0;
        owed_r[k]        <= 1'b0;
      end else begin
        if (o_rd_valid && i_rd_ready && (o_rd.id == AXI_ID_W'(k))) begin
          outstanding_r[k] <= 1'b1;
        end else if (i_beat_valid && i_beat.last && (i_beat.id == AXI_ID_W'(k))) begin
          outstanding_r[k] <= 1'b0;
        end
        if (g_context[k].dispatch_here) begin
          owed_r[k] <= 1'b1;
        end else if (wb_finish && (wb_index_r == INDEX_W'(k))) begin
          owed_r[k] <= 1'b0;
        end
      end
    end

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rd_valid && i_rd_ready && (o_rd.id == AXI_ID_W'(k))) |-> !outstanding_r[k])
    else $error("context %0d issued a second read", k);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_beat_valid && (i_beat.id == AXI_ID_W'(k)))
      |-> (outstanding_r[k] && (status_r[k] == STATUS_WAIT)))
    else $error("beat for context %0d, which waits for none", k);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((status_r[k] == STATUS_IDLE) && outstanding_r[k]))
    else $error("context %0d is idle with a read outstanding", k);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      g_context[k].dispatch_here |-> !owed_r[k])
    else $error("context %0d took a walk before answering the last", k);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_grant[k] |-> (status_r[k] == STATUS_READY))
    else $error("context %0d picked while not ready", k);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wb_finish && (wb_index_r == INDEX_W'(k))) |-> owed_r[k])
    else $error("context %0d answered a walk it does not hold", k);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      g_context[k].wb_here |-> (g_context[k].overtaken_here == wb_overtaken))
    else $error("context %0d judged its own overtake differently", k);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wb_valid_r && !wb_overtaken) |-> (wb_step_r.read != wb_step_r.finish))
  else $error("a step neither reads nor finishes");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rd_valid && !i_rd_ready) |=> (o_rd_valid && $stable(
      o_rd
  )))
  else $error("read request changed before it was accepted");

  for (genvar k = 0; k < NUM_WALKERS; k++) begin : g_burst
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (g_context[k].beat_here && (status_r[k] == STATUS_WAIT))
      |-> (i_beat.last == (!rd_line_r[k] || (beat_count_r[k] == '1))))
    else $error("context %0d got a burst of the wrong length", k);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (status_r[k] == STATUS_CACHE) |-> g_context[k].cache_here == 1'b0)
    else $error("context %0d got its cached PTE early", k);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cache_valid_r2 |-> (status_r[cache_index_r2] == STATUS_READY))
  else $error("cached PTE for a context that does not wait for it");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rd_valid && o_rd.line) |-> (o_rd.addr[LINE_OFFSET_W-1:0] == '0))
  else $error("line read not aligned");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pwc_take && gtlb_take))
  else $error("both walk caches taken");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cache_take || wb_line || gtlb_fill) |-> wb_valid_r)
  else $error("walk cache used outside a write back");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cache_valid_r1 |-> ((status_r[cache_index_r1] == STATUS_CACHE)
                     || (status_r[cache_index_r1] == STATUS_READY)))
  else $error("cached PTE read for a context that neither waits for it nor restarts");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc_valid_r |-> ((status_r[alloc_index_r] == STATUS_ISSUE)
                    || (status_r[alloc_index_r] == STATUS_READY)))
  else $error("line allocated by a context that neither issues its read nor restarts");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) gtlb_fill |-> wb_step_r.g_entry)
  else $error("G-stage TLB fill from a step without a checked G-stage PTE");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wb_valid_r |-> (status_r[wb_index_r] == STATUS_PIPE))
  else $error("write back for a context outside the pipeline");

  initial begin
    assert (NUM_WALKERS <= (1 << AXI_ID_W))
    else $fatal(1, "every context needs an AXI ID of its own");
  end
`endif

endmodule
