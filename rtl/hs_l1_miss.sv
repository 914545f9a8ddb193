// L1 miss handling: MSHRs, waiting lookups, the credit-based miss port and fill answers.
module hs_l1_miss
  import hs_pkg::*;
#(
    parameter  int unsigned MSHRS    = L1_MSHRS,
    parameter  int unsigned WAITERS  = 2 * L1_MSHRS,
    parameter  int unsigned CREDITS  = PORT_QUEUE_DEPTH,
    localparam int unsigned COUNT_W  = $clog2(WAITERS + 1),
    localparam int unsigned CREDIT_W = $clog2(CREDITS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // LOOKUP STAGE
    input  logic                    i_s1_miss,     // lookup needs a walk answer
    input  logic                    i_s1_refetch,
    input  lookup_req_t             i_s1_req,
    input  logic        [VPN_W-1:0] i_s1_vpn,      // copies of the lookup's key
    input  ctx_t                    i_s1_ctx,      // normalized
    output logic                    o_s1_park,     // no MSHR for it, replay later

    // STATUS
    output logic               o_mshr_free,
    output logic [COUNT_W-1:0] o_waiters_free,
    output logic               o_drain_busy,

    // FILL
    input logic     i_fill_valid,
    input l1_fill_t i_fill,

    // INVALIDATION
    input logic i_broadcast_valid,  // arrival cycle
    input inv_t i_broadcast,
    input logic i_inv_valid,        // cycle after the arrival, when it is applied

    // FILL ANSWERS
    output logic        o_drain_valid,
    output lookup_rsp_t o_drain_answer,
    input  logic        i_drain_grant,

    // INSTALL
    output logic       o_install_valid,
    output logic       o_install_next,   // o_install_valid of the next cycle
    output logic       o_install_drop,   // covered by the invalidation applied now
    output entry_tag_t o_install_tag,
    output xlate_t     o_install_xlate,

    // MISS PORT
    output logic      o_miss_valid,
    output miss_req_t o_miss,
    input  logic      i_miss_credit
);

  // MSHR numbers travel in miss_req_t and l1_fill_t, which name at most four.
  if (MSHRS > (1 << MSHR_W)) begin : g_mshr_limit
    $error("MSHRS exceeds the MSHR field of the miss and fill types");
  end

  localparam int unsigned VPN_LSB = PAGE_OFFSET_W;
  localparam int unsigned VPN_MSB = PAGE_OFFSET_W + VPN_W - 1;

  typedef enum logic [1:0] {
    MSHR_FREE  = 2'd0,
    MSHR_SEND  = 2'd1,  // waiting for a credit
    MSHR_WAIT  = 2'd2,  // miss sent, waiting for the fill
    MSHR_DRAIN = 2'd3   // fill held, answering waiters
  } mshr_state_e;

  // MSHR STATE
  mshr_state_e  [   MSHRS-1:0]                    state_r;
  mshr_state_e  [   MSHRS-1:0]                    state_nxt;
  logic         [   MSHRS-1:0]                    wait_r;  // state_r is MSHR_WAIT
  logic         [   MSHRS-1:0]                    held_r;  // state_r is MSHR_DRAIN
  logic         [   MSHRS-1:0]                    free_r;  // state_r is MSHR_FREE
  logic         [   MSHRS-1:0]                    prefetch_r;
  logic         [   MSHRS-1:0]                    prefetch_nxt;
  logic         [   MSHRS-1:0]                    refetch_r;
  logic         [   MSHRS-1:0]                    refetch_nxt;
  logic         [   MSHRS-1:0][        VPN_W-1:0] vpn_r;
  ctx_t         [   MSHRS-1:0]                    ctx_r;
  walk_result_t [   MSHRS-1:0]                    result_r;
  logic         [   MSHRS-1:0]                    from_walk_r;

  // WAITING LOOKUPS
  logic         [ WAITERS-1:0]                    waiter_valid_r;
  logic         [ WAITERS-1:0]                    waiter_valid_nxt;
  logic         [   MSHRS-1:0][      WAITERS-1:0] own_ready_r;  // valid, unflagged and owned
  logic         [   MSHRS-1:0][      WAITERS-1:0] own_ready_nxt;
  logic         [ WAITERS-1:0]                    waiter_flag_r;  // waits for a refetch
  logic         [ WAITERS-1:0]                    waiter_flag_nxt;
  logic         [ WAITERS-1:0][       MSHR_W-1:0] waiter_mshr_r;
  logic         [ WAITERS-1:0][        MSHRS-1:0] waiter_owner_r;  // waiter_mshr_r as one-hot
  logic         [ WAITERS-1:0][        TAG_W-1:0] waiter_tag_r;
  logic         [ WAITERS-1:0][PAGE_OFFSET_W-1:0] waiter_offset_r;
  access_e      [ WAITERS-1:0]                    waiter_access_r;
  logic         [ WAITERS-1:0]                    waiter_priv_s_r;
  logic         [ WAITERS-1:0]                    waiter_sum_r;
  logic         [ WAITERS-1:0]                    waiter_mxr_r;
  logic         [ WAITERS-1:0]                    waiter_vs_mxr_r;
  logic         [ WAITERS-1:0]                    waiter_hlvx_r;
  logic         [ WAITERS-1:0]                    waiter_v_r;  // copies of the MSHR key's modes
  logic         [ WAITERS-1:0]                    waiter_s1_paged_r;
  logic         [ WAITERS-1:0]                    waiter_g_paged_r;

  // MISS PORT STATE
  logic                                           miss_valid_r;
  logic                                           miss_valid_nxt;
  miss_req_t                                      miss_r;
  miss_req_t                                      miss_nxt;
  logic         [CREDIT_W-1:0]                    credit_r;
  logic         [CREDIT_W-1:0]                    credit_nxt;

  logic                                           install_valid_r;
  entry_tag_t                                     install_tag_r;
  xlate_t                                         install_xlate_r;

  // LOOKUP KEY
  logic         [   VPN_W-1:0]                    s1_vpn;
  ctx_t                                           s1_ctx;
  logic         [   MSHRS-1:0]                    key_hit;
  logic         [   MSHRS-1:0]                    free_vector;
  logic                                           free_any;
  logic                                           s1_join;
  logic                                           s1_allocate;
  logic                                           s1_take;
  logic         [  MSHR_W-1:0]                    s1_mshr;
  logic         [  MSHR_W-1:0]                    alloc_mshr;
  logic         [  MSHR_W-1:0]                    key_mshr;
  logic         [ WAITERS-1:0]                    slot_first;
  logic                                           slot_any;

  assign s1_vpn = i_s1_vpn;
  assign s1_ctx = i_s1_ctx;

  always_comb begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      key_hit[mshr]     = (state_r[mshr] != MSHR_FREE) && (vpn_r[mshr] == s1_vpn) &&
                          (ctx_r[mshr] == s1_ctx);
      free_vector[mshr] = (state_r[mshr] == MSHR_FREE);
    end
  end

  hs_first_index #(
      .WIDTH(MSHRS)
  ) u_alloc (
      .i_bits (free_vector),
      .o_index(alloc_mshr),
      .o_any  (free_any)
  );

  hs_onehot_index #(
      .WIDTH(MSHRS)
  ) u_key_index (
      .i_one_hot(key_hit),
      .o_index  (key_mshr)
  );

  assign s1_join     = i_s1_miss && (|key_hit);
  assign s1_allocate = i_s1_miss && !(|key_hit) && free_any;
  assign s1_take     = s1_join || s1_allocate;
  assign s1_mshr     = (|key_hit) ? key_mshr : alloc_mshr;
  assign o_s1_park   = i_s1_miss && !(|key_hit) && !free_any;
  assign o_mshr_free = free_any;

  // The slot select and the count read a copy of the valid flags of their
  // own, so that the flags themselves drive only the answer side. The copy
  // sits in a kept module, which stops synthesis from joining it with
  // waiter_valid_r.
  logic [WAITERS-1:0] waiter_free_r;  // ~waiter_valid_r

  hs_l1_copy #(
      .WIDTH      (WAITERS),
      .RESET      (1'b1),
      .RESET_VALUE('1)
  ) u_free_copy (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (1'b1),
      .i_value(~waiter_valid_nxt),
      .o_value(waiter_free_r)
  );

  hs_first_one #(
      .WIDTH(WAITERS)
  ) u_slot (
      .i_bits (waiter_free_r),
      .o_first(slot_first),
      .o_any  (slot_any)
  );

  always_comb begin
    o_waiters_free = '0;
    for (int waiter = 0; waiter < WAITERS; waiter++) begin
      o_waiters_free = o_waiters_free + COUNT_W'(waiter_free_r[waiter]);
    end
  end

  // FILL
  // A fill of the L1's epoch is kept, and an older one only when the history
  // shows that no broadcast since its epoch covers it.
  fence_t             last_fence;
  logic   [MSHRS-1:0] keep;
  logic   [MSHRS-1:0] fill_for;  // the fill names this MSHR
  logic   [MSHRS-1:0] fill_kept;
  logic               fill_ok;

  hs_l1_history #(
      .MSHRS(MSHRS)
  ) u_history (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_inv_valid         (i_broadcast_valid),
      .i_inv               (i_broadcast),
      .o_last_fence        (last_fence),
      .i_vpn               (vpn_r),
      .i_ctx               (ctx_r),
      .i_fill_valid        (i_fill_valid),
      .i_fill_mshr         (i_fill.mshr),
      .i_fill_epoch        (i_fill.epoch),
      .i_fill_fault        (i_fill.result.fault),
      .i_fill_fault_level  (i_fill.result.fault_level),
      .i_fill_fault_s1_leaf(i_fill.result.fault_s1_leaf),
      .i_fill_level        (i_fill.result.xlate.level),
      .i_fill_guest_level  (i_fill.result.xlate.guest_level),
      .i_fill_global       (i_fill.result.xlate.is_global),
      .o_keep              (keep)
  );

  always_comb begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      fill_for[mshr] = i_fill_valid && (i_fill.mshr == MSHR_W'(mshr));
    end
  end

  assign fill_kept = fill_for & keep;
  assign fill_ok   = |fill_kept;

  // ANSWER OF EACH MSHR
  // Each MSHR picks its first waiter and answers it from the held fill, or
  // from the arriving fill while it waits for one, so that the fill's MSHR
  // number only steers the last select. The wait state has its own register
  // to steer the wide result select, because the decode of state_r also
  // feeds every next-state term.
  walk_result_t [MSHRS-1:0] mshr_result;
  logic         [MSHRS-1:0] mshr_from_walk;

  always_comb begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      mshr_result[mshr]    = wait_r[mshr] ? i_fill.result : result_r[mshr];
      mshr_from_walk[mshr] = wait_r[mshr] ? i_fill.from_walk : from_walk_r[mshr];
    end
  end

  // WAITER PERMISSIONS
  // Every waiter checks its own access against the fill bus and against the
  // fill held by each MSHR, and its owner selects one result. Indexing the
  // results by the waiter's MSHR number first would put that wide select
  // ahead of the check, on the path into the answer and the drain outcome.
  logic [MSHRS-1:0] mshr_clean;  // no fault and not from a walk

  always_comb begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      mshr_clean[mshr] = (mshr_result[mshr].fault == FAULT_NONE) && !mshr_from_walk[mshr];
    end
  end

  logic [WAITERS-1:0] waiter_s1_deny;
  logic [WAITERS-1:0] waiter_g_deny;
  logic [WAITERS-1:0] waiter_refetch;

  for (genvar waiter = 0; waiter < WAITERS; waiter++) begin : g_refetch
    logic             fill_s1_deny;
    logic             fill_g_deny;
    logic [MSHRS-1:0] held_s1_deny;
    logic [MSHRS-1:0] held_g_deny;
    logic             owner_waits;
    logic             owner_s1_deny;
    logic             owner_g_deny;

    hs_l1_perm u_fill_perm (
        .i_access  (waiter_access_r[waiter]),
        .i_priv_s  (waiter_priv_s_r[waiter]),
        .i_sum     (waiter_sum_r[waiter]),
        .i_mxr     (waiter_mxr_r[waiter]),
        .i_vs_mxr  (waiter_vs_mxr_r[waiter]),
        .i_hlvx    (waiter_hlvx_r[waiter]),
        .i_v       (waiter_v_r[waiter]),
        .i_s1_paged(waiter_s1_paged_r[waiter]),
        .i_g_paged (waiter_g_paged_r[waiter]),
        .i_s1_perm (i_fill.result.xlate.s1_perm),
        .i_g_perm  (i_fill.result.xlate.g_perm),
        .o_s1_deny (fill_s1_deny),
        .o_g_deny  (fill_g_deny)
    );

    for (genvar mshr = 0; mshr < MSHRS; mshr++) begin : g_held
      hs_l1_perm u_held_perm (
          .i_access  (waiter_access_r[waiter]),
          .i_priv_s  (waiter_priv_s_r[waiter]),
          .i_sum     (waiter_sum_r[waiter]),
          .i_mxr     (waiter_mxr_r[waiter]),
          .i_vs_mxr  (waiter_vs_mxr_r[waiter]),
          .i_hlvx    (waiter_hlvx_r[waiter]),
          .i_v       (waiter_v_r[waiter]),
          .i_s1_paged(waiter_s1_paged_r[waiter]),
          .i_g_paged (waiter_g_paged_r[waiter]),
          .i_s1_perm (result_r[mshr].xlate.s1_perm),
          .i_g_perm  (result_r[mshr].xlate.g_perm),
          .o_s1_deny (held_s1_deny[mshr]),
          .o_g_deny  (held_g_deny[mshr])
      );
    end

    // The owner's state and held result are selected from registers, so
    // that the fill bus passes a single select.
    assign owner_waits = |(waiter_owner_r[waiter] & wait_r);
    assign owner_s1_deny = |(waiter_owner_r[waiter] & held_s1_deny);
    assign owner_g_deny = |(waiter_owner_r[waiter] & held_g_deny);

    assign waiter_s1_deny[waiter] = owner_waits ? fill_s1_deny : owner_s1_deny;
    assign waiter_g_deny[waiter] = owner_waits ? fill_g_deny : owner_g_deny;
    assign waiter_refetch[waiter] = |(waiter_owner_r[waiter] & mshr_clean) &&
                                    !waiter_s1_deny[waiter] && waiter_g_deny[waiter];
  end

  logic        [MSHRS-1:0][WAITERS-1:0] own_ready;
  logic        [MSHRS-1:0][WAITERS-1:0] own_pick;
  logic        [MSHRS-1:0]              own_any;
  lookup_rsp_t [MSHRS-1:0]              own_answer;
  logic        [MSHRS-1:0]              own_refetch;

  for (genvar mshr = 0; mshr < MSHRS; mshr++) begin : g_answer
    logic [        TAG_W-1:0] tag;
    logic [PAGE_OFFSET_W-1:0] offset;
    logic                     s1_deny;
    logic                     g_deny;

    assign own_ready[mshr] = own_ready_r[mshr];

    hs_first_one #(
        .WIDTH(WAITERS)
    ) u_pick (
        .i_bits (own_ready[mshr]),
        .o_first(own_pick[mshr]),
        .o_any  (own_any[mshr])
    );

    // Picked waiter
    always_comb begin
      tag    = '0;
      offset = '0;
      for (int waiter = 0; waiter < WAITERS; waiter++) begin
        if (own_pick[mshr][waiter]) begin
          tag    = tag | waiter_tag_r[waiter];
          offset = offset | waiter_offset_r[waiter];
        end
      end
    end

    assign s1_deny = |(own_pick[mshr] & waiter_s1_deny);
    assign g_deny  = |(own_pick[mshr] & waiter_g_deny);

    hs_l1_answer u_answer (
        .i_tag      (tag),
        .i_s1_deny  (s1_deny),
        .i_g_deny   (g_deny),
        .i_vpn      (vpn_r[mshr]),
        .i_offset   (offset),
        .i_result   (mshr_result[mshr]),
        .i_from_walk(mshr_from_walk[mshr]),
        .o_answer   (own_answer[mshr]),
        .o_refetch  (own_refetch[mshr])
    );
  end

  // DRAIN SELECT
  // Held fills answer first, and a kept fill takes the cycles they leave.
  // The answer is selected before the fill is known to be kept, and the
  // outcome of each MSHR is worked out beside the others, so that the keep
  // decision and the fill's MSHR number only gate the last terms. Nothing is
  // answered in the cycle an invalidation is applied, because the held fill
  // may be one that it sends again.
  logic [  MSHRS-1:0] held_vector;
  logic [  MSHRS-1:0] held_first;
  logic               held_any;
  logic [  MSHRS-1:0] drain_source;  // answer select
  logic [  MSHRS-1:0] rest_any;  // ready waiters beside the pick
  logic [  MSHRS-1:0] pick_refetch;
  logic [  MSHRS-1:0] pick_fire;  // the pick leaves if its MSHR drains
  logic [  MSHRS-1:0] drains;
  logic [  MSHRS-1:0] fired;
  logic               drain_refetch;
  logic [WAITERS-1:0] drain_answered;
  logic [WAITERS-1:0] drain_flagged;

  always_comb begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      held_vector[mshr]  = (state_r[mshr] == MSHR_DRAIN) && own_any[mshr];
      rest_any[mshr]     = |(own_ready[mshr] & ~own_pick[mshr]);
      pick_refetch[mshr] = |(own_pick[mshr] & waiter_refetch);
      pick_fire[mshr]    = own_any[mshr] && (pick_refetch[mshr] || i_drain_grant);
    end
  end

  hs_first_one #(
      .WIDTH(MSHRS)
  ) u_held (
      .i_bits (held_vector),
      .o_first(held_first),
      .o_any  (held_any)
  );

  assign drain_source = held_any ? held_first : (fill_for & own_any);
  assign drains       = i_inv_valid ? '0 : held_any ? held_first : (fill_kept & own_any);
  assign fired        = drains & pick_fire;

  always_comb begin
    o_drain_answer = '0;
    drain_answered = '0;
    drain_flagged  = '0;
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      if (drain_source[mshr]) begin
        o_drain_answer = o_drain_answer | own_answer[mshr];
      end
      if (fired[mshr] && !pick_refetch[mshr]) begin
        drain_answered = drain_answered | own_pick[mshr];
      end
      if (fired[mshr] && pick_refetch[mshr]) begin
        drain_flagged = drain_flagged | own_pick[mshr];
      end
    end
  end

  assign o_drain_valid = |(drains & ~pick_refetch);
  assign drain_refetch = |(drains & pick_refetch);

  // An MSHR drains only while it has a valid unflagged waiter, so its state
  // alone tells that fill answers are due.
  always_comb begin
    o_drain_busy = 1'b0;
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      if (state_r[mshr] == MSHR_DRAIN) begin
        o_drain_busy = 1'b1;
      end
    end
  end

  // INVALIDATION OF HELD FILLS
  // A held answer that the invalidation covers is asked for again, so that
  // nothing older than the fence leaves after the acknowledge. A held fault
  // is covered through the region of its stopping PTE.
  logic [MSHRS-1:0] held_covered;

  // Held keys are normalized, so ASID and VMID are already zero where unused.
  for (genvar mshr = 0; mshr < MSHRS; mshr++) begin : g_cover
    hs_fence_cover u_cover (
        .i_fence        (last_fence),
        .i_vpn          (vpn_r[mshr]),
        .i_v            (ctx_r[mshr].v),
        .i_asid         (ctx_r[mshr].asid),
        .i_vmid         (ctx_r[mshr].vmid),
        .i_level        (result_r[mshr].xlate.level),
        .i_guest_level  (result_r[mshr].xlate.guest_level),
        .i_global       (result_r[mshr].xlate.is_global),
        .i_fault        (result_r[mshr].fault != FAULT_NONE),
        .i_fault_level  (result_r[mshr].fault_level),
        .i_fault_s1_leaf(result_r[mshr].fault_s1_leaf),
        .o_covered      (held_covered[mshr])
    );
  end

  // SEND SELECT
  logic [ MSHRS-1:0] send_vector;
  logic [ MSHRS-1:0] send_first;
  logic              send_any;
  logic              send_mshr;
  logic              send_s1;
  logic [MSHR_W-1:0] send_index;
  logic              send_join;  // the lookup joins the MSHR being sent

  always_comb begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      send_vector[mshr] = (state_r[mshr] == MSHR_SEND);
    end
  end

  hs_first_one #(
      .WIDTH(MSHRS)
  ) u_send (
      .i_bits (send_vector),
      .o_first(send_first),
      .o_any  (send_any)
  );

  hs_onehot_index #(
      .WIDTH(MSHRS)
  ) u_send_index (
      .i_one_hot(send_first),
      .o_index  (send_index)
  );

  assign send_mshr = (credit_r != '0) && send_any;
  assign send_s1   = (credit_r != '0) && !send_any && s1_allocate;
  assign send_join = i_s1_miss && (|(key_hit & send_first));

  // Both credit counts are ready before the late send decision.
  logic [CREDIT_W-1:0] credit_spent;
  logic [CREDIT_W-1:0] credit_kept;

  assign credit_kept  = credit_r + CREDIT_W'(i_miss_credit);
  assign credit_spent = credit_r - CREDIT_W'(!i_miss_credit);

  always_comb begin
    miss_valid_nxt = send_mshr || send_s1;
    miss_nxt       = miss_r;
    if (send_mshr) begin
      miss_nxt.mshr     = send_index;
      miss_nxt.prefetch = prefetch_r[send_index] && !(send_join && !i_s1_req.prefetch);
      miss_nxt.refetch  = refetch_r[send_index] || (send_join && i_s1_refetch);
      miss_nxt.vpn      = vpn_r[send_index];
      miss_nxt.ctx      = ctx_r[send_index];
    end else if (send_s1) begin
      miss_nxt.mshr     = alloc_mshr;
      miss_nxt.prefetch = i_s1_req.prefetch;
      miss_nxt.refetch  = i_s1_refetch;
      miss_nxt.vpn      = s1_vpn;
      miss_nxt.ctx      = s1_ctx;
    end

    credit_nxt = miss_valid_nxt ? credit_spent : credit_kept;
  end

  // MSHR NEXT STATE
  logic [MSHRS-1:0] mshr_pending;  // unanswered waiters remain after this cycle
  logic [MSHRS-1:0] mshr_flagged;  // some waiter needs a refetch
  logic [MSHRS-1:0] flag_clear;
  logic [MSHRS-1:0] flag_clear_r;

  // Whether the MSHR drains enters last, so that the drain decision, which
  // waits for the lookup stage's answer and the keep decision, stays near the
  // end of the path.
  always_comb begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      logic [WAITERS-1:0] owned;

      for (int waiter = 0; waiter < WAITERS; waiter++) begin
        owned[waiter] = waiter_valid_r[waiter] && waiter_owner_r[waiter][mshr];
      end

      mshr_pending[mshr] = (s1_take && (s1_mshr == MSHR_W'(mshr))) ||
                           (drains[mshr] ? (rest_any[mshr] || !pick_fire[mshr]) : own_any[mshr]);
      mshr_flagged[mshr] = |(owned & waiter_flag_r) || (fired[mshr] && pick_refetch[mshr]);
    end
  end

  always_comb begin
    state_nxt    = state_r;
    prefetch_nxt = prefetch_r;
    refetch_nxt  = refetch_r;
    flag_clear   = '0;

    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      case (state_r[mshr])
        // The flags of a free MSHR are never read, so they follow the lookup
        // stage without waiting for the allocate decision.
        MSHR_FREE: begin
          prefetch_nxt[mshr] = i_s1_req.prefetch;
          refetch_nxt[mshr]  = i_s1_refetch;
          if (s1_allocate && (alloc_mshr == MSHR_W'(mshr))) begin
            state_nxt[mshr] = send_s1 ? MSHR_WAIT : MSHR_SEND;
          end
        end

        MSHR_SEND: begin
          if (send_mshr && (send_index == MSHR_W'(mshr))) begin
            state_nxt[mshr] = MSHR_WAIT;
          end
        end

        MSHR_WAIT: begin
          if (fill_for[mshr] && !keep[mshr]) begin
            state_nxt[mshr] = MSHR_SEND;
          end else if (fill_kept[mshr]) begin
            if (mshr_pending[mshr]) begin
              state_nxt[mshr] = MSHR_DRAIN;
            end else if (mshr_flagged[mshr]) begin
              state_nxt[mshr]   = MSHR_SEND;
              refetch_nxt[mshr] = 1'b1;
              flag_clear[mshr]  = 1'b1;
            end else begin
              state_nxt[mshr] = MSHR_FREE;
            end
          end
        end

        MSHR_DRAIN: begin
          if (i_inv_valid && held_covered[mshr]) begin
            state_nxt[mshr]   = MSHR_SEND;
            refetch_nxt[mshr] = refetch_r[mshr] || mshr_flagged[mshr];
            flag_clear[mshr]  = 1'b1;
          end else if (mshr_pending[mshr]) begin
            state_nxt[mshr] = MSHR_DRAIN;
          end else if (mshr_flagged[mshr]) begin
            state_nxt[mshr]   = MSHR_SEND;
            refetch_nxt[mshr] = 1'b1;
            flag_clear[mshr]  = 1'b1;
          end else begin
            state_nxt[mshr] = MSHR_FREE;
          end
        end
      endcase

      // A lookup that joins a miss not yet sent makes it a demand miss, and a
      // refetch, so that the sent request serves every waiter.
      if (i_s1_miss && key_hit[mshr]) begin
        if (state_r[mshr] == MSHR_SEND) begin
          prefetch_nxt[mshr] = prefetch_r[mshr] && i_s1_req.prefetch;
        end
        refetch_nxt[mshr] = refetch_nxt[mshr] || i_s1_refetch;
      end
    end
  end

  // WAITER NEXT STATE
  // Refetch flags are cleared one cycle after their MSHR is sent again. It
  // sits in the send state for that cycle, where no fill can reach it. The
  // flag of a free slot is held clear, so a lookup taking the slot finds it
  // clear and the late take decision stays off the flags.
  always_comb begin
    waiter_valid_nxt = waiter_valid_r & ~drain_answered;
    waiter_flag_nxt  = (waiter_flag_r | drain_flagged) & waiter_valid_r;
    for (int waiter = 0; waiter < WAITERS; waiter++) begin
      if (flag_clear_r[waiter_mshr_r[waiter]]) begin
        waiter_flag_nxt[waiter] = 1'b0;
      end
    end
    if (s1_take) begin
      waiter_valid_nxt = waiter_valid_nxt | slot_first;
    end
  end

  // Ready flags of the next cycle, one set per MSHR, so that the pick of
  // each MSHR starts from registers that nothing else reads.
  logic [MSHRS-1:0] s1_owner;

  assign s1_owner = MSHRS'(1) << s1_mshr;

  always_comb begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      for (int waiter = 0; waiter < WAITERS; waiter++) begin
        own_ready_nxt[mshr][waiter] = waiter_valid_nxt[waiter] && !waiter_flag_nxt[waiter] &&
                                      (slot_first[waiter] ? s1_owner[mshr] :
                                                            waiter_owner_r[waiter][mshr]);
      end
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= {MSHRS{MSHR_FREE}};
      wait_r          <= '0;
      held_r          <= '0;
      free_r          <= '1;
      waiter_valid_r  <= '0;
      own_ready_r     <= '0;
      waiter_flag_r   <= '0;
      miss_valid_r    <= 1'b0;
      credit_r        <= CREDIT_W'(CREDITS);
      install_valid_r <= 1'b0;
      flag_clear_r    <= '0;
    end else begin
      state_r <= state_nxt;
      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        wait_r[mshr] <= (state_nxt[mshr] == MSHR_WAIT);
        held_r[mshr] <= (state_nxt[mshr] == MSHR_DRAIN);
        free_r[mshr] <= (state_nxt[mshr] == MSHR_FREE);
      end
      waiter_valid_r  <= waiter_valid_nxt;
      own_ready_r     <= own_ready_nxt;
      waiter_flag_r   <= waiter_flag_nxt;
      miss_valid_r    <= miss_valid_nxt;
      credit_r        <= credit_nxt;
      install_valid_r <= o_install_next;
      flag_clear_r    <= flag_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    prefetch_r <= prefetch_nxt;
    refetch_r  <= refetch_nxt;
    miss_r     <= miss_nxt;

    // The key is written to every free MSHR and the waiter to the free slot
    // whether or not the lookup takes them, which keeps the late take decision
    // off the enables. Neither is read while it is free. The key enables read
    // a copy of the free flags, so that the decode of state_r, which the
    // allocation waits for, drives few pins.
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      if (free_r[mshr]) begin
        vpn_r[mshr] <= s1_vpn;
        ctx_r[mshr] <= s1_ctx;
      end
    end

    // Every MSHR that holds no fill takes the fill bus each cycle, to keep
    // the fill's MSHR number and keep decision off the enables. A waiting
    // MSHR reads the bus itself, and it leaves the wait state only in the
    // cycle that its own fill arrives. The enables read a copy of the drain
    // state, because its decode from state_r also steers the fill answers.
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      if (!held_r[mshr]) begin
        result_r[mshr]    <= i_fill.result;
        from_walk_r[mshr] <= i_fill.from_walk;
      end
    end

    for (int waiter = 0; waiter < WAITERS; waiter++) begin
      if (slot_first[waiter]) begin
        waiter_mshr_r[waiter]     <= s1_mshr;
        waiter_owner_r[waiter]    <= s1_owner;
        waiter_tag_r[waiter]      <= i_s1_req.tag;
        waiter_offset_r[waiter]   <= i_s1_req.vaddr[PAGE_OFFSET_W-1:0];
        waiter_access_r[waiter]   <= i_s1_req.access;
        waiter_priv_s_r[waiter]   <= i_s1_req.priv_s;
        waiter_sum_r[waiter]      <= i_s1_req.sum;
        waiter_mxr_r[waiter]      <= i_s1_req.mxr;
        waiter_vs_mxr_r[waiter]   <= i_s1_req.vs_mxr;
        waiter_hlvx_r[waiter]     <= i_s1_req.hlvx;
        waiter_v_r[waiter]        <= s1_ctx.v;
        waiter_s1_paged_r[waiter] <= (s1_ctx.s1_mode != MODE_BARE);
        waiter_g_paged_r[waiter]  <= s1_ctx.v && (s1_ctx.g_mode != MODE_BARE);
      end
    end

    install_tag_r   <= ctx_tag(ctx_r[i_fill.mshr], vpn_r[i_fill.mshr]);
    install_xlate_r <= i_fill.result.xlate;
  end

  // A fill kept in the arrival cycle of a broadcast was not judged against
  // it, so its install is checked when the broadcast is applied. A fault is
  // never installed, so the compare takes no fault.
  logic install_covered;

  hs_fence_cover u_install_cover (
      .i_fence      (last_fence),
      .i_vpn        (install_tag_r.vpn),
      .i_v          (install_tag_r.v),
      .i_asid       (install_tag_r.asid),
      .i_vmid       (install_tag_r.vmid),
      .i_level      (install_xlate_r.level),
      .i_guest_level(install_xlate_r.guest_level),
      .i_global     (install_xlate_r.is_global),
      .i_fault      (1'b0),
      .i_fault_level(LEVEL_4K),
      .o_covered    (install_covered)
  );

  assign o_install_next  = fill_ok && (i_fill.result.fault == FAULT_NONE);
  assign o_install_valid = install_valid_r;
  assign o_install_drop  = i_inv_valid && install_covered;
  assign o_install_tag   = install_tag_r;
  assign o_install_xlate = install_xlate_r;
  assign o_miss_valid    = miss_valid_r && i_rst_n;
  assign o_miss          = miss_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [  MSHRS-1:0] has_waiter;
  logic [  MSHRS-1:0] waiting;
  logic [  MSHRS-1:0] draining;
  logic [WAITERS-1:0] drain_waiting;

  always_comb begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      waiting[mshr]  = (state_r[mshr] == MSHR_WAIT);
      draining[mshr] = (state_r[mshr] == MSHR_DRAIN);
    end
    has_waiter = '0;
    for (int waiter = 0; waiter < WAITERS; waiter++) begin
      if (waiter_valid_r[waiter]) begin
        has_waiter[waiter_mshr_r[waiter]] = 1'b1;
      end
      drain_waiting[waiter] = waiter_valid_r[waiter] && !waiter_flag_r[waiter] &&
                              (state_r[waiter_mshr_r[waiter]] == MSHR_DRAIN);
    end
  end

  a_credit_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDIT_W'(CREDITS));
  a_send_has_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) miss_valid_nxt |-> (credit_r != '0));
  a_credit_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_miss_credit |-> (credit_r < CREDIT_W'(CREDITS)));
  a_fill_for_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_valid |-> (state_r[i_fill.mshr] == MSHR_WAIT));
  a_fill_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_valid |-> (32'(i_fill.mshr) < MSHRS));
  a_one_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(key_hit));
  a_waiter_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_take |-> ((slot_first & waiter_valid_r) == '0));
  a_one_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(slot_first));
  a_free_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) waiter_free_r == ~waiter_valid_r);
  for (genvar mshr = 0; mshr < MSHRS; mshr++) begin : g_ready_check
    for (genvar waiter = 0; waiter < WAITERS; waiter++) begin : g_waiter
      a_ready_copy :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        own_ready_r[mshr][waiter] ==
          (waiter_valid_r[waiter] && !waiter_flag_r[waiter] && waiter_owner_r[waiter][mshr]));
    end
  end

  ctx_t key_ctx;

  assign key_ctx = ctx_normalize(i_s1_req.ctx);

  a_key_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s1_miss |->
    (i_s1_vpn == i_s1_req.vaddr[VPN_MSB:VPN_LSB]) && (i_s1_ctx == key_ctx));
  a_busy_has_waiter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (~free_vector & ~has_waiter) == '0);
  a_waiter_busy_mshr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (has_waiter & free_vector) == '0);
  a_drain_has_waiter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drain_busy == (drain_waiting != '0));
  a_flag_clear_send :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (flag_clear_r & ~send_vector) == '0);
  a_send_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send_mshr |->
    (miss_nxt.prefetch == prefetch_nxt[send_index]) && (miss_nxt.refetch == refetch_nxt[send_index]));
  a_drain_refetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (drains != '0) |-> (drain_refetch == |(drains & own_refetch)));
  a_drains_selected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (drains & ~drain_source) == '0);
  for (genvar waiter = 0; waiter < WAITERS; waiter++) begin : g_owner_check
    a_owner_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      waiter_valid_r[waiter] |-> (waiter_owner_r[waiter] == (MSHRS'(1) << waiter_mshr_r[waiter])));
  end
  a_drain_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(drain_source));
  a_slot_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_take |-> slot_any);
  for (genvar waiter = 0; waiter < WAITERS; waiter++) begin : g_mode_check
    a_waiter_modes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) waiter_valid_r[waiter] |->
      (waiter_v_r[waiter] == ctx_r[waiter_mshr_r[waiter]].v) &&
      (waiter_s1_paged_r[waiter] == (ctx_r[waiter_mshr_r[waiter]].s1_mode != MODE_BARE)) &&
      (waiter_g_paged_r[waiter] == (ctx_r[waiter_mshr_r[waiter]].v &&
                                    (ctx_r[waiter_mshr_r[waiter]].g_mode != MODE_BARE))));
  end
  a_wait_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r == waiting);
  a_free_copy_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_r == free_vector);
  a_held_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r == draining);
  a_flag_needs_waiter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (waiter_flag_r & ~waiter_valid_r) == '0);
  a_held_not_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (held_vector & fill_for) == '0);
`endif

endmodule
