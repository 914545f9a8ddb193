// L1 miss handling: MSHRs, waiting lookups, the credit-based miss port and fill answers.
module hs_l1_miss
  import hs_pkg::*;
#(
    parameter  int unsigned MSHRS    = L1_MSHRS,
    parameter  int unsigned WAITERS  = 2 * L1_MSHRS,
    parameter  int unsigned CREDITS  = PORT_QUEUE_DEPTH,
    localparam int unsigned WAITER_W = (WAITERS > 1) ? $clog2(WAITERS) : 1,
    localparam int unsigned COUNT_W  = $clog2(WAITERS + 1),
    localparam int unsigned CREDIT_W = $clog2(CREDITS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // LOOKUP STAGE
    input  logic        i_s1_miss,     // lookup needs a walk answer
    input  logic        i_s1_refetch,
    input  lookup_req_t i_s1_req,
    output logic        o_s1_park,     // no MSHR for it, replay later

    // STATUS
    output logic               o_mshr_free,
    output logic [COUNT_W-1:0] o_waiters_free,
    output logic               o_drain_busy,

    // FILL
    input logic                   i_fill_valid,
    input l1_fill_t               i_fill,
    input logic     [EPOCH_W-1:0] i_epoch,

    // INVALIDATION
    input logic   i_inv_valid,
    input fence_t i_inv_fence,

    // FILL ANSWERS
    output logic        o_drain_valid,
    output lookup_rsp_t o_drain_answer,
    input  logic        i_drain_grant,

    // INSTALL
    output logic       o_install_valid,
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

  function automatic logic [MSHRS-1:0] first_mshr(logic [MSHRS-1:0] vector);
    logic [MSHRS-1:0] below;
    below = vector << 1;
    for (int shift = 1; shift < MSHRS; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return vector & ~below;
  endfunction

  function automatic logic [WAITERS-1:0] first_waiter(logic [WAITERS-1:0] vector);
    logic [WAITERS-1:0] below;
    below = vector << 1;
    for (int shift = 1; shift < WAITERS; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return vector & ~below;
  endfunction

  function automatic logic [MSHR_W-1:0] mshr_index(logic [MSHRS-1:0] one_hot);
    logic [MSHR_W-1:0] index;
    index = '0;
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      if (one_hot[mshr]) begin
        index = index | MSHR_W'(mshr);
      end
    end
    return index;
  endfunction

  function automatic logic [WAITER_W-1:0] waiter_index(logic [WAITERS-1:0] one_hot);
    logic [WAITER_W-1:0] index;
    index = '0;
    for (int waiter = 0; waiter < WAITERS; waiter++) begin
      if (one_hot[waiter]) begin
        index = index | WAITER_W'(waiter);
      end
    end
    return index;
  endfunction

  // MSHR STATE
  mshr_state_e  [   MSHRS-1:0]                    state_r;
  mshr_state_e  [   MSHRS-1:0]                    state_nxt;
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
  logic         [ WAITERS-1:0]                    waiter_flag_r;  // waits for a refetch
  logic         [ WAITERS-1:0]                    waiter_flag_nxt;
  logic         [ WAITERS-1:0][       MSHR_W-1:0] waiter_mshr_r;
  logic         [ WAITERS-1:0][        TAG_W-1:0] waiter_tag_r;
  logic         [ WAITERS-1:0][PAGE_OFFSET_W-1:0] waiter_offset_r;
  access_e      [ WAITERS-1:0]                    waiter_access_r;
  logic         [ WAITERS-1:0]                    waiter_priv_s_r;
  logic         [ WAITERS-1:0]                    waiter_sum_r;
  logic         [ WAITERS-1:0]                    waiter_mxr_r;
  logic         [ WAITERS-1:0]                    waiter_vs_mxr_r;
  logic         [ WAITERS-1:0]                    waiter_hlvx_r;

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
  logic         [   MSHRS-1:0]                    free_first;
  logic                                           s1_join;
  logic                                           s1_allocate;
  logic                                           s1_take;
  logic         [  MSHR_W-1:0]                    s1_mshr;
  logic         [  MSHR_W-1:0]                    alloc_mshr;
  logic         [ WAITERS-1:0]                    slot_first;
  logic         [WAITER_W-1:0]                    slot;

  assign s1_vpn = i_s1_req.vaddr[VPN_MSB:VPN_LSB];
  assign s1_ctx = ctx_normalize(i_s1_req.ctx);

  always_comb begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      key_hit[mshr]     = (state_r[mshr] != MSHR_FREE) && (vpn_r[mshr] == s1_vpn) &&
                          (ctx_r[mshr] == s1_ctx);
      free_vector[mshr] = (state_r[mshr] == MSHR_FREE);
    end
  end

  assign free_first  = first_mshr(free_vector);
  assign alloc_mshr  = mshr_index(free_first);
  assign s1_join     = i_s1_miss && (|key_hit);
  assign s1_allocate = i_s1_miss && !(|key_hit) && (|free_vector);
  assign s1_take     = s1_join || s1_allocate;
  assign s1_mshr     = (|key_hit) ? mshr_index(key_hit) : alloc_mshr;
  assign o_s1_park   = i_s1_miss && !(|key_hit) && !(|free_vector);
  assign o_mshr_free = |free_vector;

  assign slot_first  = first_waiter(~waiter_valid_r);
  assign slot        = waiter_index(slot_first);

  always_comb begin
    o_waiters_free = '0;
    for (int waiter = 0; waiter < WAITERS; waiter++) begin
      o_waiters_free = o_waiters_free + COUNT_W'(!waiter_valid_r[waiter]);
    end
  end

  // FILL
  logic fill_ok;
  logic fill_stale;

  assign fill_ok    = i_fill_valid && (i_fill.epoch == i_epoch);
  assign fill_stale = i_fill_valid && (i_fill.epoch != i_epoch);

  // WAITER REFETCH
  // Every waiter checks the G-stage permission of both the arriving fill and
  // its held fill beside the pick, to keep the pick and the fill's MSHR number
  // off the path to the refetch decision.
  logic [WAITERS-1:0] waiter_fill;  // its MSHR takes the fill in this cycle
  logic [WAITERS-1:0] refetch_fill;
  logic [WAITERS-1:0] refetch_held;
  logic [WAITERS-1:0] waiter_refetch;

  for (genvar waiter = 0; waiter < WAITERS; waiter++) begin : g_refetch
    logic [MSHR_W-1:0] mshr;
    logic              fill_s1_deny;
    logic              fill_g_deny;
    logic              held_s1_deny;
    logic              held_g_deny;

    assign mshr = waiter_mshr_r[waiter];

    hs_l1_perm u_fill_perm (
        .i_access  (waiter_access_r[waiter]),
        .i_priv_s  (waiter_priv_s_r[waiter]),
        .i_sum     (waiter_sum_r[waiter]),
        .i_mxr     (waiter_mxr_r[waiter]),
        .i_vs_mxr  (waiter_vs_mxr_r[waiter]),
        .i_hlvx    (waiter_hlvx_r[waiter]),
        .i_v       (ctx_r[mshr].v),
        .i_s1_paged(ctx_r[mshr].s1_mode != MODE_BARE),
        .i_g_paged (ctx_r[mshr].v && (ctx_r[mshr].g_mode != MODE_BARE)),
        .i_s1_perm (i_fill.result.xlate.s1_perm),
        .i_g_perm  (i_fill.result.xlate.g_perm),
        .o_s1_deny (fill_s1_deny),
        .o_g_deny  (fill_g_deny)
    );

    hs_l1_perm u_held_perm (
        .i_access  (waiter_access_r[waiter]),
        .i_priv_s  (waiter_priv_s_r[waiter]),
        .i_sum     (waiter_sum_r[waiter]),
        .i_mxr     (waiter_mxr_r[waiter]),
        .i_vs_mxr  (waiter_vs_mxr_r[waiter]),
        .i_hlvx    (waiter_hlvx_r[waiter]),
        .i_v       (ctx_r[mshr].v),
        .i_s1_paged(ctx_r[mshr].s1_mode != MODE_BARE),
        .i_g_paged (ctx_r[mshr].v && (ctx_r[mshr].g_mode != MODE_BARE)),
        .i_s1_perm (result_r[mshr].xlate.s1_perm),
        .i_g_perm  (result_r[mshr].xlate.g_perm),
        .o_s1_deny (held_s1_deny),
        .o_g_deny  (held_g_deny)
    );

    assign refetch_fill[waiter] = (i_fill.result.fault == FAULT_NONE) && !i_fill.from_walk &&
                                  !fill_s1_deny && fill_g_deny;
    assign refetch_held[waiter] = (result_r[mshr].fault == FAULT_NONE) && !from_walk_r[mshr] &&
                                  !held_s1_deny && held_g_deny;
    assign waiter_fill[waiter] = i_fill_valid && (mshr == i_fill.mshr);
    assign waiter_refetch[waiter] = waiter_fill[waiter] ? refetch_fill[waiter] : refetch_held[waiter];
  end

  // DRAIN SELECT
  // Answers are held back in the cycle an invalidation is applied, because the
  // held fill may be one that the invalidation sends again.
  logic         [      WAITERS-1:0] drain_ready;
  logic         [      WAITERS-1:0] drain_pick;
  logic                             drain_any;
  logic         [       MSHR_W-1:0] drain_mshr;
  logic         [        TAG_W-1:0] drain_tag;
  logic         [PAGE_OFFSET_W-1:0] drain_offset;
  logic         [              1:0] drain_access;
  logic                             drain_priv_s;
  logic                             drain_sum;
  logic                             drain_mxr;
  logic                             drain_vs_mxr;
  logic                             drain_hlvx;
  logic                             drain_use_fill;
  walk_result_t                     drain_result;
  logic                             drain_from_walk;
  logic                             drain_refetch;
  logic                             answer_refetch;
  logic                             drain_blocked;  // picked a fill that turns out stale
  logic                             drain_fire;
  logic         [      WAITERS-1:0] drain_answered;
  logic         [      WAITERS-1:0] drain_flagged;

  always_comb begin
    for (int waiter = 0; waiter < WAITERS; waiter++) begin
      drain_ready[waiter] = waiter_valid_r[waiter] && !waiter_flag_r[waiter] && !i_inv_valid &&
                            ((state_r[waiter_mshr_r[waiter]] == MSHR_DRAIN) || waiter_fill[waiter]);
    end
  end

  assign drain_pick     = first_waiter(drain_ready);
  assign drain_any      = |drain_ready;
  assign drain_use_fill = |(drain_pick & waiter_fill);
  assign drain_refetch  = |(drain_pick & waiter_refetch);

  // Picked waiter
  always_comb begin
    drain_mshr   = '0;
    drain_tag    = '0;
    drain_offset = '0;
    drain_access = '0;
    drain_priv_s = 1'b0;
    drain_sum    = 1'b0;
    drain_mxr    = 1'b0;
    drain_vs_mxr = 1'b0;
    drain_hlvx   = 1'b0;
    for (int waiter = 0; waiter < WAITERS; waiter++) begin
      if (drain_pick[waiter]) begin
        drain_mshr   = drain_mshr | waiter_mshr_r[waiter];
        drain_tag    = drain_tag | waiter_tag_r[waiter];
        drain_offset = drain_offset | waiter_offset_r[waiter];
        drain_access = drain_access | waiter_access_r[waiter];
        drain_priv_s = drain_priv_s | waiter_priv_s_r[waiter];
        drain_sum    = drain_sum | waiter_sum_r[waiter];
        drain_mxr    = drain_mxr | waiter_mxr_r[waiter];
        drain_vs_mxr = drain_vs_mxr | waiter_vs_mxr_r[waiter];
        drain_hlvx   = drain_hlvx | waiter_hlvx_r[waiter];
      end
    end
  end

  assign drain_result    = drain_use_fill ? i_fill.result : result_r[drain_mshr];
  assign drain_from_walk = drain_use_fill ? i_fill.from_walk : from_walk_r[drain_mshr];

  hs_l1_answer u_answer (
      .i_tag      (drain_tag),
      .i_access   (access_e'(drain_access)),
      .i_priv_s   (drain_priv_s),
      .i_sum      (drain_sum),
      .i_mxr      (drain_mxr),
      .i_vs_mxr   (drain_vs_mxr),
      .i_hlvx     (drain_hlvx),
      .i_v        (ctx_r[drain_mshr].v),
      .i_s1_mode  (ctx_r[drain_mshr].s1_mode),
      .i_g_mode   (ctx_r[drain_mshr].g_mode),
      .i_vpn      (vpn_r[drain_mshr]),
      .i_offset   (drain_offset),
      .i_result   (drain_result),
      .i_from_walk(drain_from_walk),
      .o_answer   (o_drain_answer),
      .o_refetch  (answer_refetch)
  );

  assign drain_blocked  = drain_use_fill && fill_stale;
  assign o_drain_valid  = drain_any && !drain_blocked && !drain_refetch;
  assign drain_fire     = drain_any && !drain_blocked && (drain_refetch || i_drain_grant);
  assign drain_answered = (drain_fire && !drain_refetch) ? drain_pick : '0;
  assign drain_flagged  = (drain_fire && drain_refetch) ? drain_pick : '0;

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
  // A held translation that the invalidation covers, and any held fault, is
  // asked for again, so that nothing older than the fence leaves after the
  // acknowledge.
  logic [MSHRS-1:0] held_covered;

  // Held keys are normalized, so ASID and VMID are already zero where unused.
  for (genvar mshr = 0; mshr < MSHRS; mshr++) begin : g_cover
    hs_l1_cover u_cover (
        .i_fence      (i_inv_fence),
        .i_vpn        (vpn_r[mshr]),
        .i_v          (ctx_r[mshr].v),
        .i_asid       (ctx_r[mshr].asid),
        .i_vmid       (ctx_r[mshr].vmid),
        .i_level      (result_r[mshr].xlate.level),
        .i_guest_level(result_r[mshr].xlate.guest_level),
        .i_global     (result_r[mshr].xlate.is_global),
        .o_covered    (held_covered[mshr])
    );
  end

  // SEND SELECT
  logic [ MSHRS-1:0] send_vector;
  logic [ MSHRS-1:0] send_first;
  logic              send_mshr;
  logic              send_s1;
  logic [MSHR_W-1:0] send_index;
  logic              send_join;  // the lookup joins the MSHR being sent

  always_comb begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      send_vector[mshr] = (state_r[mshr] == MSHR_SEND);
    end
  end

  assign send_first = first_mshr(send_vector);
  assign send_index = mshr_index(send_first);
  assign send_mshr  = (credit_r != '0) && (|send_vector);
  assign send_s1    = (credit_r != '0) && !(|send_vector) && s1_allocate;
  assign send_join  = i_s1_miss && (|(key_hit & send_first));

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

    credit_nxt = credit_r - CREDIT_W'(miss_valid_nxt) + CREDIT_W'(i_miss_credit);
  end

  // MSHR NEXT STATE
  logic [MSHRS-1:0] mshr_pending;  // unanswered waiters remain after this cycle
  logic [MSHRS-1:0] mshr_flagged;  // some waiter needs a refetch
  logic [MSHRS-1:0] flag_clear;
  logic [MSHRS-1:0] flag_clear_r;

  // The picked waiter enters last, so that the drain decision, which waits
  // for the lookup stage's answer, stays near the end of the path.
  always_comb begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      logic [WAITERS-1:0] owned;
      logic               picked;

      for (int waiter = 0; waiter < WAITERS; waiter++) begin
        owned[waiter] = waiter_valid_r[waiter] && (waiter_mshr_r[waiter] == MSHR_W'(mshr));
      end
      picked = |(owned & drain_pick);

      mshr_pending[mshr] = (s1_take && (s1_mshr == MSHR_W'(mshr))) ||
                           |(owned & ~waiter_flag_r & ~drain_pick) || (picked && !drain_fire);
      mshr_flagged[mshr] = |(owned & waiter_flag_r) || (picked && drain_fire && drain_refetch);
    end
  end

  always_comb begin
    state_nxt    = state_r;
    prefetch_nxt = prefetch_r;
    refetch_nxt  = refetch_r;
    flag_clear   = '0;

    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      case (state_r[mshr])
        MSHR_FREE: begin
          if (s1_allocate && (alloc_mshr == MSHR_W'(mshr))) begin
            state_nxt[mshr]    = send_s1 ? MSHR_WAIT : MSHR_SEND;
            prefetch_nxt[mshr] = i_s1_req.prefetch;
            refetch_nxt[mshr]  = i_s1_refetch;
          end
        end

        MSHR_SEND: begin
          if (send_mshr && (send_index == MSHR_W'(mshr))) begin
            state_nxt[mshr] = MSHR_WAIT;
          end
        end

        MSHR_WAIT: begin
          if (fill_stale && (i_fill.mshr == MSHR_W'(mshr))) begin
            state_nxt[mshr] = MSHR_SEND;
          end else if (fill_ok && (i_fill.mshr == MSHR_W'(mshr))) begin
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
          if (i_inv_valid && ((result_r[mshr].fault != FAULT_NONE) || held_covered[mshr])) begin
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
      if (s1_join && (s1_mshr == MSHR_W'(mshr))) begin
        if (state_r[mshr] == MSHR_SEND) begin
          prefetch_nxt[mshr] = prefetch_r[mshr] && i_s1_req.prefetch;
        end
        refetch_nxt[mshr] = refetch_nxt[mshr] || i_s1_refetch;
      end
    end
  end

  // WAITER NEXT STATE
  // Refetch flags are cleared one cycle after their MSHR is sent again. It
  // sits in the send state for that cycle, where no fill can reach it.
  always_comb begin
    waiter_valid_nxt = waiter_valid_r & ~drain_answered;
    waiter_flag_nxt  = waiter_flag_r | drain_flagged;
    for (int waiter = 0; waiter < WAITERS; waiter++) begin
      if (flag_clear_r[waiter_mshr_r[waiter]]) begin
        waiter_flag_nxt[waiter] = 1'b0;
      end
    end
    if (s1_take) begin
      waiter_valid_nxt[slot] = 1'b1;
      waiter_flag_nxt[slot]  = 1'b0;
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= {MSHRS{MSHR_FREE}};
      waiter_valid_r  <= '0;
      waiter_flag_r   <= '0;
      miss_valid_r    <= 1'b0;
      credit_r        <= CREDIT_W'(CREDITS);
      install_valid_r <= 1'b0;
      flag_clear_r    <= '0;
    end else begin
      state_r         <= state_nxt;
      waiter_valid_r  <= waiter_valid_nxt;
      waiter_flag_r   <= waiter_flag_nxt;
      miss_valid_r    <= miss_valid_nxt;
      credit_r        <= credit_nxt;
      install_valid_r <= fill_ok && (i_fill.result.fault == FAULT_NONE);
      flag_clear_r    <= flag_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    prefetch_r <= prefetch_nxt;
    refetch_r  <= refetch_nxt;
    miss_r     <= miss_nxt;

    if (s1_allocate) begin
      vpn_r[alloc_mshr] <= s1_vpn;
      ctx_r[alloc_mshr] <= s1_ctx;
    end

    if (fill_ok) begin
      result_r[i_fill.mshr]    <= i_fill.result;
      from_walk_r[i_fill.mshr] <= i_fill.from_walk;
    end

    if (s1_take) begin
      waiter_mshr_r[slot]   <= s1_mshr;
      waiter_tag_r[slot]    <= i_s1_req.tag;
      waiter_offset_r[slot] <= i_s1_req.vaddr[PAGE_OFFSET_W-1:0];
      waiter_access_r[slot] <= i_s1_req.access;
      waiter_priv_s_r[slot] <= i_s1_req.priv_s;
      waiter_sum_r[slot]    <= i_s1_req.sum;
      waiter_mxr_r[slot]    <= i_s1_req.mxr;
      waiter_vs_mxr_r[slot] <= i_s1_req.vs_mxr;
      waiter_hlvx_r[slot]   <= i_s1_req.hlvx;
    end

    install_tag_r   <= ctx_tag(ctx_r[i_fill.mshr], vpn_r[i_fill.mshr]);
    install_xlate_r <= i_fill.result.xlate;
  end

  assign o_install_valid = install_valid_r;
  assign o_install_tag   = install_tag_r;
  assign o_install_xlate = install_xlate_r;
  assign o_miss_valid    = miss_valid_r && i_rst_n;
  assign o_miss          = miss_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [  MSHRS-1:0] has_waiter;
  logic [WAITERS-1:0] drain_waiting;

  always_comb begin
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_take |-> !waiter_valid_r[slot]);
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_any |-> (drain_refetch == answer_refetch));
`endif

endmodule
