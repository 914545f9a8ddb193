// L1 TLB of one lookup port: two-stage lookup pipeline over a flop array, with hit under miss.
module hs_l1_tlb
  import hs_pkg::*;
#(
    parameter int unsigned ENTRIES = L1D_ENTRIES,
    parameter int unsigned MSHRS   = L1_MSHRS,
    parameter int unsigned CREDITS = PORT_QUEUE_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // LOOKUP PORT
    input  logic        i_lookup_valid,
    output logic        o_lookup_ready,
    input  lookup_req_t i_lookup,
    output logic        o_answer_valid,
    output lookup_rsp_t o_answer,

    // MISS PORT
    output logic      o_miss_valid,
    output miss_req_t o_miss,
    input  logic      i_miss_credit,

    // FILL
    input logic     i_fill_valid,
    input l1_fill_t i_fill,

    // INVALIDATION
    input  logic i_inv_valid,
    input  inv_t i_inv,
    output logic o_inv_ack
);

  // Two waiting lookups per MSHR. A lookup is accepted only while a waiter
  // slot is left for it and for the lookup ahead of it in the pipeline.
  localparam int unsigned WAITERS = 2 * MSHRS;
  localparam int unsigned COUNT_W = $clog2(WAITERS + 1);
  localparam int unsigned VPN_LSB = PAGE_OFFSET_W;
  localparam int unsigned VPN_MSB = PAGE_OFFSET_W + VPN_W - 1;
  localparam int unsigned SV39_SIGN = 38;  // top address bit of Sv39
  localparam int unsigned SV48_SIGN = 47;
  localparam int unsigned SV39X4_GPA_W = 41;
  localparam int unsigned SV48X4_GPA_W = 50;
  localparam int unsigned GROUP = 8;  // entries per stage-1 match group
  localparam int unsigned GROUPS = (ENTRIES + GROUP - 1) / GROUP;
  localparam int unsigned PROBE_SPAN = 4;  // entries per copy of the probe
  localparam int unsigned PROBES = (ENTRIES + PROBE_SPAN - 1) / PROBE_SPAN;

  // INVALIDATION
  // The broadcast is compared in its arrival cycle and applied in the next:
  // entries and the install of that cycle are cleared, the lookup stage
  // filters its hit, and held fills that it covers are asked for again. The
  // acknowledge follows one cycle later.
  logic inv_valid_r;
  logic ack_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inv_valid_r <= 1'b0;
      ack_r       <= 1'b0;
    end else begin
      inv_valid_r <= i_inv_valid;
      ack_r       <= inv_valid_r;
    end
  end

  assign o_inv_ack = ack_r && i_rst_n;

  // MISS HANDLING
  logic                      s1_miss;
  logic                      s1_refetch;
  logic                      s1_park;
  logic                      mshr_free;
  logic        [COUNT_W-1:0] waiters_free;
  logic                      drain_busy;
  logic                      drain_valid;
  lookup_rsp_t               drain_answer;
  logic                      drain_grant;
  logic                      install_valid;
  logic                      install_next;
  logic                      install_drop;
  entry_tag_t                install_tag;
  xlate_t                    install_xlate;
  lookup_req_t               s1_req_r;

  // The miss unit's key has registers of its own, normalized a cycle ahead,
  // because the mode bits of s1_req_r would otherwise fan out to every field
  // that the normalization clears. They sit in a kept module, which stops
  // synthesis from joining them with s1_req_r.
  logic        [  VPN_W-1:0] s1_vpn_r;
  ctx_t                      s1_ctx_r;

  hs_l1_miss #(
      .MSHRS  (MSHRS),
      .WAITERS(WAITERS),
      .CREDITS(CREDITS)
  ) u_miss (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_s1_miss        (s1_miss),
      .i_s1_refetch     (s1_refetch),
      .i_s1_req         (s1_req_r),
      .i_s1_vpn         (s1_vpn_r),
      .i_s1_ctx         (s1_ctx_r),
      .o_s1_park        (s1_park),
      .o_mshr_free      (mshr_free),
      .o_waiters_free   (waiters_free),
      .o_drain_busy     (drain_busy),
      .i_fill_valid     (i_fill_valid),
      .i_fill           (i_fill),
      .i_broadcast_valid(i_inv_valid),
      .i_broadcast      (i_inv),
      .i_inv_valid      (inv_valid_r),
      .o_drain_valid    (drain_valid),
      .o_drain_answer   (drain_answer),
      .i_drain_grant    (drain_grant),
      .o_install_valid  (install_valid),
      .o_install_next   (install_next),
      .o_install_drop   (install_drop),
      .o_install_tag    (install_tag),
      .o_install_xlate  (install_xlate),
      .o_miss_valid     (o_miss_valid),
      .o_miss           (o_miss),
      .i_miss_credit    (i_miss_credit)
  );

  // STAGE 0 ARBITRATION
  // The compare port serves, in order, a fill install, a replayed lookup that
  // found no MSHR, and a new lookup. Ready is low while either of the first two
  // is waiting, while fill answers are due, and while a lookup could find
  // neither an MSHR nor a waiter slot behind the one in stage 1.
  logic        s1_valid_r;
  logic        replay_valid_r;
  lookup_req_t replay_req_r;
  logic        replay_go;
  logic        lookup_fire;
  logic        s0_valid;
  lookup_req_t s0_req;

  // The lookup in stage 1 can need an MSHR unless it is settled locally or hits
  // an entry that no G-stage denial or invalidation can take from it. A G-stage
  // denial of any match counts, which needs no first-match select.
  logic        s1_may_miss;
  logic        s1_may_wait;

  assign s1_may_wait = s1_may_miss || (s1_valid_r && inv_valid_r);
  assign o_lookup_ready = i_rst_n && !install_valid && !replay_valid_r && !drain_busy &&
                          !(s1_may_wait && !mshr_free) &&
                          (waiters_free > COUNT_W'(s1_may_wait));

  assign replay_go = replay_valid_r && !install_valid && !s1_valid_r && mshr_free &&
                     (waiters_free != '0);
  assign lookup_fire = i_lookup_valid && o_lookup_ready;
  assign s0_valid = replay_go || lookup_fire;
  // A waiting replay holds the ready low, so it alone can select the request.
  assign s0_req = replay_valid_r ? replay_req_r : i_lookup;
  // The lookup's ASID and VMID reach the compare without the mode selects of
  // ctx_tag, which would sit on the compare path. The compare ignores them
  // wherever those selects would clear them, and a Bare pass-through lookup
  // never uses its match.
  entry_tag_t port_tag;
  entry_tag_t replay_tag;

  always_comb begin
    port_tag        = ctx_tag(i_lookup.ctx, i_lookup.vaddr[VPN_MSB:VPN_LSB]);
    port_tag.asid   = i_lookup.ctx.asid;
    port_tag.vmid   = i_lookup.ctx.vmid;
    replay_tag      = ctx_tag(replay_req_r.ctx, replay_req_r.vaddr[VPN_MSB:VPN_LSB]);
    replay_tag.asid = replay_req_r.ctx.asid;
    replay_tag.vmid = replay_req_r.ctx.vmid;
  end

  // Every four entries get their own copy of the probe and of its select
  // register, so that no select or probe bit drives more than a few entries.
  // A select is set while neither an install nor a replay waits, and also
  // while its span holds no valid entry, whose compare no probe changes. The
  // span term keeps the copies apart, so synthesis does not join them. On
  // replay_valid_r the select would share a net with the request select and
  // every stage 0 check. The same select gives each span the request that its
  // permission checks read, for the same reason.
  logic        [PROBES-1:0] probe_port_r;
  logic                     probe_port_nxt;
  logic        [PROBES-1:0] span_used;
  entry_tag_t               held_tag;
  entry_tag_t  [PROBES-1:0] probe;
  lookup_req_t [PROBES-1:0] span_req;

  assign probe_port_nxt = !install_next && !s1_park && !(replay_valid_r && !replay_go);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_port_r <= '1;
    end else begin
      probe_port_r <= {PROBES{probe_port_nxt}} | ~span_used;
    end
  end

  assign held_tag = install_valid ? install_tag : replay_tag;

  for (genvar copy = 0; copy < PROBES; copy++) begin : g_probe
    assign probe[copy]    = probe_port_r[copy] ? port_tag : held_tag;
    assign span_req[copy] = probe_port_r[copy] ? i_lookup : replay_req_r;
  end

  // STAGE 0 ADDRESS CHECKS
  logic s0_passthrough;
  logic s0_pass_fault;
  logic s0_noncanonical;
  logic s0_gpa_fault;

  always_comb begin
    s0_passthrough = (s0_req.ctx.s1_mode == MODE_BARE) &&
                     (!s0_req.ctx.v || (s0_req.ctx.g_mode == MODE_BARE));
    s0_pass_fault = (s0_req.vaddr[XLEN-1:PA_W] != '0);

    case (s0_req.ctx.s1_mode)
      MODE_SV39:
      s0_noncanonical = (s0_req.vaddr[XLEN-1:SV39_SIGN] != '0) && (s0_req.vaddr[XLEN-1:SV39_SIGN] != '1);
      MODE_SV48:
      s0_noncanonical = (s0_req.vaddr[XLEN-1:SV48_SIGN] != '0) && (s0_req.vaddr[XLEN-1:SV48_SIGN] != '1);
      default: s0_noncanonical = 1'b0;
    endcase

    s0_gpa_fault = 1'b0;
    if (s0_req.ctx.v && (s0_req.ctx.s1_mode == MODE_BARE)) begin
      case (s0_req.ctx.g_mode)
        MODE_SV39: s0_gpa_fault = (s0_req.vaddr[XLEN-1:SV39X4_GPA_W] != '0);
        MODE_SV48: s0_gpa_fault = (s0_req.vaddr[XLEN-1:SV48X4_GPA_W] != '0);
        default:   s0_gpa_fault = 1'b0;
      endcase
    end
  end

  // ENTRY ARRAY
  logic   [ENTRIES-1:0] match;
  logic   [ENTRIES-1:0] covered;
  logic   [ENTRIES-1:0] s1_match_r;
  logic   [ENTRIES-1:0] s0_match;
  logic   [ GROUPS-1:0] s0_found;
  logic   [ GROUPS-1:0] s1_found_r;
  perm_t  [ENTRIES-1:0] entry_s1_perm;
  perm_t  [ENTRIES-1:0] entry_g_perm;
  logic   [ENTRIES-1:0] read_first;
  logic                 read_hit;
  logic                 read_covered;
  xlate_t               read_xlate;

  hs_l1_array #(
      .ENTRIES(ENTRIES),
      .PROBE_SPAN(PROBE_SPAN)
  ) u_array (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_probe        (probe),
      .o_match        (match),
      .o_span_used    (span_used),
      .i_install_valid(install_valid),
      .i_install_drop (install_drop),
      .i_install_tag  (install_tag),
      .i_install_xlate(install_xlate),
      .i_inv_valid    (i_inv_valid),
      .i_inv_fence    (i_inv.fence),
      .o_covered      (covered),
      .o_s1_perm      (entry_s1_perm),
      .o_g_perm       (entry_g_perm),
      .i_read_first   (read_first),
      .o_read_xlate   (read_xlate)
  );

  // STAGE 0 MATCH
  // The match is not masked with the entries an install replaces, because an
  // install never shares the compare port with a lookup. Nor is it masked
  // with the late s0_valid: stage 1 reads the match only with s1_valid_r.
  // It is also reduced by groups, so that the ready reduces only a few
  // registers.
  localparam int unsigned PADDED = GROUPS * GROUP;

  logic [PADDED-1:0] s0_match_padded;

  assign s0_match = match & ~covered;

  always_comb begin
    s0_match_padded              = '0;
    s0_match_padded[ENTRIES-1:0] = s0_match;
  end

  for (genvar group = 0; group < GROUPS; group++) begin : g_found
    assign s0_found[group] = |s0_match_padded[group*GROUP+:GROUP];
  end

  // STAGE 0 PERMISSIONS
  // Every entry checks the lookup's access beside the compare, and stage 1
  // takes the result of its hit from a register. The check after the read
  // would sit between the match and the miss decision. An entry cannot change
  // between the stages, because an install never shares a cycle with a
  // lookup in stage 0. A span that can hold a valid entry selects the replay
  // while one waits and the port otherwise, and an empty span has no match to
  // read, so every check that stage 1 reads is of the stage-0 request.
  logic [ENTRIES-1:0] entry_s1_deny;
  logic [ENTRIES-1:0] entry_g_deny;
  logic [ENTRIES-1:0] entry_s1_deny_r;
  logic [ENTRIES-1:0] entry_g_deny_r;
  logic               s1_g_denied;  // some match is denied by the G stage

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_perm
    localparam int unsigned SPAN = entry / PROBE_SPAN;

    hs_l1_perm u_perm (
        .i_access  (span_req[SPAN].access),
        .i_priv_s  (span_req[SPAN].priv_s),
        .i_sum     (span_req[SPAN].sum),
        .i_mxr     (span_req[SPAN].mxr),
        .i_vs_mxr  (span_req[SPAN].vs_mxr),
        .i_hlvx    (span_req[SPAN].hlvx),
        .i_v       (span_req[SPAN].ctx.v),
        .i_s1_paged(span_req[SPAN].ctx.s1_mode != MODE_BARE),
        .i_g_paged (span_req[SPAN].ctx.v && (span_req[SPAN].ctx.g_mode != MODE_BARE)),
        .i_s1_perm (entry_s1_perm[entry]),
        .i_g_perm  (entry_g_perm[entry]),
        .o_s1_deny (entry_s1_deny[entry]),
        .o_g_deny  (entry_g_deny[entry])
    );
  end

  // STAGE 1 REGISTERS
  logic s1_passthrough_r;
  logic s1_pass_fault_r;
  logic s1_noncanonical_r;
  logic s1_gpa_fault_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r     <= 1'b0;
      s1_match_r     <= '0;
      s1_found_r     <= '0;
      replay_valid_r <= 1'b0;
    end else begin
      s1_valid_r     <= s0_valid;
      s1_match_r     <= s0_match;
      s1_found_r     <= s0_found;
      replay_valid_r <= s1_park || (replay_valid_r && !replay_go);
    end
  end

  always_ff @(posedge i_clk) begin
    if (s0_valid) begin
      s1_req_r          <= s0_req;
      s1_passthrough_r  <= s0_passthrough;
      s1_pass_fault_r   <= s0_pass_fault;
      s1_noncanonical_r <= s0_noncanonical;
      s1_gpa_fault_r    <= s0_gpa_fault;
      entry_s1_deny_r   <= entry_s1_deny;
      entry_g_deny_r    <= entry_g_deny;
    end
    if (s1_park) begin
      replay_req_r <= s1_req_r;
    end
  end

  hs_l1_copy #(
      .WIDTH(VPN_W + $bits(ctx_t))
  ) u_key_copy (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (s0_valid),
      .i_value({s0_req.vaddr[VPN_MSB:VPN_LSB], ctx_normalize(s0_req.ctx)}),
      .o_value({s1_vpn_r, s1_ctx_r})
  );

  // STAGE 1 HIT SELECT
  // The first match is found by group, from the registered group flags, and
  // within each group. The miss decision needs only single bits of the first
  // match, which are selected within each group before the group select, so
  // that it does not wait for the wide one-hot vector.
  logic [PADDED-1:0] match_padded;
  logic [PADDED-1:0] s1_deny_padded;
  logic [PADDED-1:0] g_deny_padded;
  logic [PADDED-1:0] covered_padded;
  logic [GROUPS-1:0] group_first;
  logic [GROUPS-1:0] group_s1_deny;
  logic [GROUPS-1:0] group_g_deny;
  logic [GROUPS-1:0] group_covered;
  logic [PADDED-1:0] member_first;
  logic [PADDED-1:0] padded_first;
  logic              hit_s1_deny;
  logic              hit_g_deny;

  logic [GROUPS-1:0] member_any;

  always_comb begin
    match_padded                = '0;
    s1_deny_padded              = '0;
    g_deny_padded               = '0;
    covered_padded              = '0;
    match_padded[ENTRIES-1:0]   = s1_match_r;
    s1_deny_padded[ENTRIES-1:0] = entry_s1_deny_r;
    g_deny_padded[ENTRIES-1:0]  = entry_g_deny_r;
    covered_padded[ENTRIES-1:0] = covered;
  end

  hs_first_one #(
      .WIDTH(GROUPS)
  ) u_group_first (
      .i_bits (s1_found_r),
      .o_first(group_first),
      .o_any  (read_hit)
  );

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    hs_first_one #(
        .WIDTH(GROUP)
    ) u_member_first (
        .i_bits (match_padded[group*GROUP+:GROUP]),
        .o_first(member_first[group*GROUP+:GROUP]),
        .o_any  (member_any[group])
    );

    assign group_s1_deny[group] = |(member_first[group*GROUP+:GROUP] & s1_deny_padded[group*GROUP+:GROUP]);
    assign group_g_deny[group]  = |(member_first[group*GROUP+:GROUP] & g_deny_padded[group*GROUP+:GROUP]);
    assign group_covered[group] = |(member_first[group*GROUP+:GROUP] & covered_padded[group*GROUP+:GROUP]);
    assign padded_first[group*GROUP+:GROUP] =
        (group_first[group] && s1_valid_r) ? member_first[group*GROUP+:GROUP] : '0;
  end

  assign read_first   = padded_first[ENTRIES-1:0];
  assign hit_s1_deny  = |(group_first & group_s1_deny);
  assign hit_g_deny   = |(group_first & group_g_deny);
  assign read_covered = |(group_first & group_covered);

  // STAGE 1 HIT CHECK
  walk_result_t hit_result;
  lookup_rsp_t  hit_answer;
  logic         hit_refetch;
  logic         s1_local;
  logic         s1_hit;
  logic         s1_answers;  // stage 1 takes the answer register
  logic         s1_answer_valid;
  lookup_rsp_t  s1_answer;

  always_comb begin
    hit_result       = '0;
    hit_result.fault = FAULT_NONE;
    hit_result.xlate = read_xlate;
  end


  hs_l1_answer u_hit_answer (
      .i_tag      (s1_req_r.tag),
      .i_s1_deny  (hit_s1_deny),
      .i_g_deny   (hit_g_deny),
      .i_vpn      (s1_req_r.vaddr[VPN_MSB:VPN_LSB]),
      .i_offset   (s1_req_r.vaddr[PAGE_OFFSET_W-1:0]),
      .i_result   (hit_result),
      .i_from_walk(1'b0),
      .o_answer   (hit_answer),
      .o_refetch  (hit_refetch)
  );

  assign s1_local = s1_noncanonical_r || s1_passthrough_r || s1_gpa_fault_r;
  assign s1_may_miss = s1_valid_r && !s1_local && ((s1_found_r == '0) || s1_g_denied);
  assign s1_g_denied = |(s1_match_r & entry_g_deny_r);
  assign s1_hit = read_hit && !read_covered;
  assign s1_answers = s1_valid_r && (s1_local || read_hit);
  assign s1_answer_valid = s1_valid_r && (s1_local || (s1_hit && !hit_refetch));
  assign s1_miss = s1_valid_r && !s1_local && (!s1_hit || hit_refetch);
  assign s1_refetch = s1_hit && hit_refetch;

  always_comb begin
    s1_answer = hit_answer;
    if (s1_noncanonical_r) begin
      s1_answer       = '0;
      s1_answer.tag   = s1_req_r.tag;
      s1_answer.fault = FAULT_PAGE;
    end else if (s1_passthrough_r) begin
      s1_answer     = '0;
      s1_answer.tag = s1_req_r.tag;
      if (s1_pass_fault_r) begin
        s1_answer.fault = FAULT_ACCESS;
      end else begin
        s1_answer.ppn = s1_req_r.vaddr[PA_W-1:PAGE_OFFSET_W];
      end
    end else if (s1_gpa_fault_r) begin
      s1_answer       = '0;
      s1_answer.tag   = s1_req_r.tag;
      s1_answer.fault = FAULT_GUEST_PAGE;
      s1_answer.gpa   = s1_req_r.vaddr[GPA_W-1:0];
    end
  end

  // ANSWER
  // Stage 1 takes the answer register for every local answer and every hit,
  // which registers alone decide, so that the wide answer select does not
  // wait for the hit check. A hit that turns out covered or to need a refetch
  // leaves the register empty for that cycle. Fill answers take the cycles
  // that stage 1 leaves.
  logic        answer_valid_r;
  lookup_rsp_t answer_r;

  assign drain_grant = !s1_answers;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      answer_valid_r <= 1'b0;
    end else begin
      answer_valid_r <= s1_answer_valid || (drain_valid && drain_grant);
    end
  end

  always_ff @(posedge i_clk) begin
    answer_r <= s1_answers ? s1_answer : drain_answer;
  end

  assign o_answer_valid = answer_valid_r && i_rst_n;
  assign o_answer       = answer_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_lookup_ready && !o_answer_valid);
  a_install_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) install_valid |-> !s0_valid);
  a_accept_to_stage1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup_fire |=> s1_valid_r);
  a_answer_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_answer_valid |-> s1_answers);
  a_hit_in_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_answer_valid |=> o_answer_valid && (o_answer.tag == $past(
      s1_req_r.tag
  )));
  a_one_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_answer_valid |-> !(drain_valid && drain_grant));
  a_single_park :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_park |-> !replay_valid_r);
  a_found_groups :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (s1_match_r != '0) == read_hit);
  a_probe_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (probe_port_r | {PROBES{install_valid || replay_valid_r}}) == '1);
  a_group_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) member_any == s1_found_r);
  a_first_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r |-> (read_first == (s1_match_r & (~s1_match_r + 1'b1))));
  a_ack_in_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_inv_valid |-> ##2 o_inv_ack);
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_span_check
    a_span_request :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s0_valid && match[entry] |-> (span_req[entry/PROBE_SPAN] == s0_req));
  end

  logic read_s1_deny;
  logic read_g_deny;

  hs_l1_perm u_read_perm (
      .i_access  (s1_req_r.access),
      .i_priv_s  (s1_req_r.priv_s),
      .i_sum     (s1_req_r.sum),
      .i_mxr     (s1_req_r.mxr),
      .i_vs_mxr  (s1_req_r.vs_mxr),
      .i_hlvx    (s1_req_r.hlvx),
      .i_v       (s1_req_r.ctx.v),
      .i_s1_paged(s1_req_r.ctx.s1_mode != MODE_BARE),
      .i_g_paged (s1_req_r.ctx.v && (s1_req_r.ctx.g_mode != MODE_BARE)),
      .i_s1_perm (read_xlate.s1_perm),
      .i_g_perm  (read_xlate.g_perm),
      .o_s1_deny (read_s1_deny),
      .o_g_deny  (read_g_deny)
  );

  a_deny_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r && read_hit |-> (hit_s1_deny == read_s1_deny) && (hit_g_deny == read_g_deny));
`endif

endmodule
