// Formal harness of one L1 TLB against a miss path that fills every miss once.
module hs_l1_tlb_formal
  import hs_pkg::*;
#(
    parameter  int unsigned ENTRIES      = 2,
    parameter  int unsigned MSHRS        = 1,
    parameter  int unsigned CREDITS      = 4,
    parameter  bit          BOUNDED      = 1'b0,  // no broadcast, and the answer time is checked
    parameter  int unsigned OWN_BOUND    = 8,
    parameter  bit          BROADCASTS   = 1'b1,
    parameter  int unsigned TAG_BITS     = 1,  // outstanding lookups are 2**TAG_BITS
    parameter  int unsigned PAGE_BITS    = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // free inputs
    input logic                 i_lookup_valid,
    input logic [PAGE_BITS-1:0] i_lookup_page,
    input logic [          1:0] i_lookup_access,
    input logic                 i_credit,
    input logic                 i_fill,
    input logic                 i_fill_pick,  // which MSHR is filled or credited, when both could be
    input logic                 i_from_walk,
    input logic                 i_inv_valid,
    input logic                 i_inv_has_addr,
    input logic [PAGE_BITS-1:0] i_inv_page,
    input logic                 i_fill_old_epoch  // the fill carries the epoch of its miss
);

  localparam int unsigned TAGS = 1 << TAG_BITS;
  localparam int unsigned PAGES = 1 << PAGE_BITS;
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);
  localparam int unsigned AGE_W = $clog2(OWN_BOUND + 2);
  localparam logic [PPN_W-1:0] FRAME_BASE = PPN_W'('h40);

  // PAGE TABLE
  // Page p maps to frame 0x40 + p with every permission but U, and the last
  // page faults in the walk. Frames are stored and passed on, never computed,
  // so fixed distinct values stand for any.
  function automatic walk_result_t translation(logic [PAGE_BITS-1:0] page);
    walk_result_t result;
    result = '0;
    if (32'(page) == PAGES - 1) begin
      result.fault = FAULT_PAGE;
    end else begin
      result.xlate.ppn     = FRAME_BASE + PPN_W'(page);
      result.xlate.s1_perm = '{r: 1'b1, w: 1'b1, x: 1'b1, u: 1'b0};
      result.xlate.g_perm  = '1;
    end
    return result;
  endfunction

  function automatic lookup_rsp_t expected(logic [PAGE_BITS-1:0] page);
    lookup_rsp_t answer;
    answer = '0;
    if (32'(page) == PAGES - 1) answer.fault = FAULT_PAGE;
    else answer.ppn = FRAME_BASE + PPN_W'(page);
    return answer;
  endfunction

  logic start_r = 1'b1;

  always @(posedge i_clk) start_r <= 1'b0;

  always_comb begin
    if (start_r) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // DUT
  `include "hs_l1_tlb_dut.svh"

  assign dut_rst_n    = i_rst_n;
  assign lookup_valid = i_lookup_valid;
  assign miss_credit  = i_credit;
  assign inv_valid    = i_inv_valid;

  // LOOKUPS
  // One Sv39 context in S mode. A lookup is held until taken and carries the
  // lowest tag without an answer outstanding.
  logic [TAGS-1:0]                outstanding_r;
  logic [TAGS-1:0][PAGE_BITS-1:0] page_r;
  logic [TAGS-1:0][    AGE_W-1:0] age_r;
  logic [TAG_BITS-1:0]            lookup_tag;
  logic                           tag_free;
  logic                           hold_q;
  logic [PAGE_BITS-1:0]           page_q;
  logic [          1:0]           access_q;
  logic [TAG_BITS-1:0]            tag_q;
  logic                           accept;

  always_comb begin
    lookup_tag = '0;
    tag_free   = 1'b0;
    for (int tag = TAGS - 1; tag >= 0; tag--) begin
      if (!outstanding_r[tag]) begin
        lookup_tag = TAG_BITS'(tag);
        tag_free   = 1'b1;
      end
    end
    if (hold_q) lookup_tag = tag_q;

    lookup             = '0;
    lookup.tag         = TAG_W'(lookup_tag);
    lookup.vaddr       = 64'(i_lookup_page) << PAGE_OFFSET_W;
    lookup.access      = (i_lookup_access == 2'd1) ? ACCESS_FETCH : ACCESS_LOAD;
    lookup.priv_s      = 1'b1;
    lookup.ctx.s1_mode = MODE_SV39;
    lookup.ctx.s1_root = PPN_W'('h100);
    if (hold_q) assume (i_lookup_valid && i_lookup_page == page_q && i_lookup_access == access_q);
    if (i_lookup_valid && !hold_q) assume (tag_free);
  end

  assign accept = i_lookup_valid && lookup_ready;

  always @(posedge i_clk) begin
    hold_q   <= i_rst_n && i_lookup_valid && !lookup_ready;
    page_q   <= i_lookup_page;
    access_q <= i_lookup_access;
    tag_q    <= lookup_tag;
  end

  // BROADCASTS
  // Broadcasts are at least two cycles apart and each takes the next epoch.
  // An SFENCE.VMA covers every page or the named one.
  logic [EPOCH_W-1:0] epoch_r;
  logic               inv_q;

  always_comb begin
    inv                = '0;
    inv.epoch          = epoch_r + 1'b1;
    inv.fence.kind     = FENCE_SFENCE_VMA;
    inv.fence.has_addr = i_inv_has_addr;
    inv.fence.addr     = 64'(i_inv_page) << PAGE_OFFSET_W;
    if (BOUNDED || !BROADCASTS || inv_q || !i_rst_n) assume (!i_inv_valid);
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r <= '0;
      inv_q   <= 1'b0;
    end else begin
      inv_q <= i_inv_valid;
      if (i_inv_valid) epoch_r <= epoch_r + 1'b1;
    end
  end

  // MISS PATH
  // Each MSHR has at most one miss in the scheduler or beyond. The credit
  // comes back once for each miss, and the fill follows the credit, at most
  // one per cycle. A fill carries the epoch of the miss or the current one.
  localparam int unsigned MSHR_BITS = (MSHRS > 1) ? $clog2(MSHRS) : 1;

  logic [ MSHRS-1:0]                sent_r;  // miss out, fill not yet seen
  logic [ MSHRS-1:0]                credited_r;
  logic [ MSHRS-1:0][PAGE_BITS-1:0] miss_page_r;
  logic [ MSHRS-1:0][  EPOCH_W-1:0] miss_epoch_r;
  logic [CREDIT_W-1:0]              credits_r;
  logic [MSHR_BITS-1:0]             fill_mshr;
  logic [MSHR_BITS-1:0]             credit_mshr;
  logic                             fill_due;
  logic                             credit_due;

  always_comb begin
    fill_due    = 1'b0;
    fill_mshr   = '0;
    credit_due  = 1'b0;
    credit_mshr = '0;
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      if (sent_r[mshr] && credited_r[mshr] && (!fill_due || i_fill_pick)) begin
        fill_due  = 1'b1;
        fill_mshr = MSHR_BITS'(mshr);
      end
      if (sent_r[mshr] && !credited_r[mshr] && (!credit_due || i_fill_pick)) begin
        credit_due  = 1'b1;
        credit_mshr = MSHR_BITS'(mshr);
      end
    end

    fill_valid     = i_fill && fill_due;
    fill           = '0;
    fill.mshr      = MSHR_W'(fill_mshr);
    fill.from_walk = i_from_walk;
    fill.result    = translation(miss_page_r[fill_mshr]);
    fill.epoch     = i_fill_old_epoch ? miss_epoch_r[fill_mshr] : epoch_r;

    if (i_credit) assume (credit_due && i_rst_n);
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r     <= '0;
      credited_r <= '0;
      credits_r  <= CREDIT_W'(CREDITS);
    end else begin
      credits_r <= credits_r - CREDIT_W'(miss_valid) + CREDIT_W'(i_credit);
      if (i_credit) credited_r[credit_mshr] <= 1'b1;
      if (fill_valid) begin
        sent_r[fill_mshr]     <= 1'b0;
        credited_r[fill_mshr] <= 1'b0;
      end
      if (miss_valid) begin
        sent_r[miss.mshr[MSHR_BITS-1:0]]       <= 1'b1;
        credited_r[miss.mshr[MSHR_BITS-1:0]]   <= 1'b0;
        miss_page_r[miss.mshr[MSHR_BITS-1:0]]  <= miss.vpn[PAGE_BITS-1:0];
        miss_epoch_r[miss.mshr[MSHR_BITS-1:0]] <= epoch_r;
      end
    end
  end

  // ANSWER BOOKKEEPING
  // The age of a lookup counts only the cycles in which no miss of the port
  // is out, so it is the time that the L1 itself adds to the miss path's.
  always @(posedge i_clk) begin
    for (int tag = 0; tag < TAGS; tag++) begin
      if (!i_rst_n) begin
        outstanding_r[tag] <= 1'b0;
      end else if (accept && 32'(lookup_tag) == tag) begin
        outstanding_r[tag] <= 1'b1;
        page_r[tag]        <= i_lookup_page;
        age_r[tag]         <= '0;
      end else begin
        if (answer_valid && 32'(answer.tag) == tag) outstanding_r[tag] <= 1'b0;
        if (sent_r == '0 && age_r[tag] != '1) age_r[tag] <= age_r[tag] + 1'b1;
      end
    end
  end

  logic        answer_known;
  lookup_rsp_t answer_expected;

  always_comb begin
    answer_known        = 32'(answer.tag) < TAGS && outstanding_r[answer.tag[TAG_BITS-1:0]];
    answer_expected     = expected(page_r[answer.tag[TAG_BITS-1:0]]);
    answer_expected.tag = answer.tag;
  end

  // PROPERTIES
  // An answer names an outstanding tag and carries the page's translation.
  // A miss goes out only with a credit in hand, for a page of a lookup still
  // outstanding, and never for an MSHR whose miss is still out.
  always @(posedge i_clk) begin
    if (i_rst_n && !start_r) begin
      if (answer_valid) begin
        a_answer_known : assert (answer_known);
        a_answer_value : assert (answer == answer_expected);
      end
      if (miss_valid) begin
        a_miss_credit : assert (credits_r != '0);
        a_miss_mshr : assert (32'(miss.mshr) < MSHRS && !sent_r[miss.mshr[MSHR_BITS-1:0]]);
        for (int mshr = 0; mshr < MSHRS; mshr++) begin
          if (sent_r[mshr]) assert (miss_page_r[mshr] != miss.vpn[PAGE_BITS-1:0]);
        end
      end
      if (BOUNDED) begin
        for (int tag = 0; tag < TAGS; tag++) begin
          if (outstanding_r[tag]) assert (age_r[tag] <= AGE_W'(OWN_BOUND));
        end
      end
    end
  end

  // INVARIANTS
  // They tie each tag to the one place that holds it, each MSHR to its place
  // in the miss port and its credit, and every held result, entry and
  // install to the page table, so that the induction closes at a small depth.
  localparam int unsigned WAITERS = 2 * MSHRS;

  ctx_t lookup_ctx;

  always_comb begin
    lookup_ctx         = '0;
    lookup_ctx.s1_mode = MODE_SV39;
    lookup_ctx.s1_root = PPN_W'('h100);
  end

  function automatic logic known_vpn(logic [VPN_W-1:0] vpn);
    return vpn[VPN_W-1:PAGE_BITS] == '0;
  endfunction

  function automatic logic known_request(lookup_req_t request);
    return 32'(request.tag) < TAGS && outstanding_r[request.tag[TAG_BITS-1:0]]
        && request.vaddr == 64'(page_r[request.tag[TAG_BITS-1:0]]) << PAGE_OFFSET_W
        && request.access inside {ACCESS_FETCH, ACCESS_LOAD} && request.priv_s && !request.sum && !request.mxr
        && !request.vs_mxr && !request.hlvx && !request.prefetch && request.ctx == lookup_ctx;
  endfunction

  function automatic logic known_entry(entry_tag_t tag, xlate_t xlate);
    walk_result_t result;
    result = translation(tag.vpn[PAGE_BITS-1:0]);
    return tag == ctx_tag(lookup_ctx, tag.vpn) && known_vpn(tag.vpn) && result.fault == FAULT_NONE
        && xlate == result.xlate;
  endfunction

  logic [MSHRS-1:0] queued;  // the miss sits in the miss port's register

  always_comb begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      queued[mshr] = u_dut.u_miss.miss_valid_r && 32'(u_dut.u_miss.miss_r.mshr) == mshr;
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n && !start_r) begin
      // tags: each outstanding one is held in exactly one place
      for (int tag = 0; tag < TAGS; tag++) begin
        automatic int holders = 0;
        if (u_dut.s1_valid_r && 32'(u_dut.s1_req_r.tag) == tag) holders++;
        if (u_dut.replay_valid_r && 32'(u_dut.replay_req_r.tag) == tag) holders++;
        if (u_dut.answer_valid_r && 32'(u_dut.answer_r.tag) == tag) holders++;
        for (int waiter = 0; waiter < WAITERS; waiter++) begin
          if (u_dut.u_miss.waiter_valid_r[waiter] && 32'(u_dut.u_miss.waiter_tag_r[waiter]) == tag) holders++;
        end
        assert (holders == (outstanding_r[tag] ? 1 : 0));
      end
      if (u_dut.s1_valid_r) begin
        assert (known_request(u_dut.s1_req_r));
        assert (u_dut.s1_vpn_r == u_dut.s1_req_r.vaddr[12+:VPN_W] && u_dut.s1_ctx_r == ctx_normalize(lookup_ctx));
        assert (!u_dut.s1_passthrough_r && !u_dut.s1_pass_fault_r && !u_dut.s1_noncanonical_r && !u_dut.s1_gpa_fault_r);
        assert (u_dut.s1_found_r == (u_dut.s1_match_r != '0));
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (u_dut.s1_match_r[entry]) begin
            assert (u_dut.u_array.valid_r[entry] && u_dut.u_array.tag_r[entry].vpn == u_dut.s1_vpn_r);
            assert (!u_dut.entry_s1_deny_r[entry] && !u_dut.entry_g_deny_r[entry]);
          end
        end
      end
      if (u_dut.replay_valid_r) assert (known_request(u_dut.replay_req_r));
      if (hold_q) assert (32'(tag_q) < TAGS && !outstanding_r[tag_q]);
      if (u_dut.answer_valid_r) begin
        assert (32'(u_dut.answer_r.tag) < TAGS);
        assert (u_dut.answer_r == answer_expected);
      end

      // probe and request selects
      for (int entry = 0; entry < ENTRIES; entry++) begin
        assert (u_dut.probe_port_r[entry/u_dut.PROBE_SPAN] || u_dut.install_valid || u_dut.replay_valid_r);
        if (u_dut.replay_valid_r && u_dut.u_array.valid_r[entry]) assert (!u_dut.probe_port_r[entry/u_dut.PROBE_SPAN]);
        if (u_dut.s0_valid && u_dut.match[entry]) assert (u_dut.span_req[entry/u_dut.PROBE_SPAN] == u_dut.s0_req);
      end

      assert (inv_q == u_dut.inv_valid_r);
      if (u_dut.ack_r) assert (!inv_q);

      // entries and the install
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (u_dut.u_array.valid_r[entry]) assert (known_entry(u_dut.u_array.tag_r[entry], u_dut.u_array.xlate_r[entry]));
      end
      if (u_dut.u_miss.install_valid_r) begin
        assert (known_entry(u_dut.u_miss.install_tag_r, u_dut.u_miss.install_xlate_r));
      end

      // MSHRs, credits and the miss port
      assert (credits_r == u_dut.u_miss.credit_r + CREDIT_W'(u_dut.u_miss.miss_valid_r));
      begin
        automatic int owed = 0;
        for (int mshr = 0; mshr < MSHRS; mshr++) if (sent_r[mshr] && !credited_r[mshr]) owed++;
        assert (32'(credits_r) + owed == CREDITS);
      end
      if (u_dut.u_miss.miss_valid_r) assert (32'(u_dut.u_miss.miss_r.mshr) < MSHRS);
      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        assert (u_dut.u_miss.wait_r[mshr] == (u_dut.u_miss.state_r[mshr] == 2'd2));
        assert (u_dut.u_miss.held_r[mshr] == (u_dut.u_miss.state_r[mshr] == 2'd3));
        assert (u_dut.u_miss.free_r[mshr] == (u_dut.u_miss.state_r[mshr] == 2'd0));
        assert ((u_dut.u_miss.state_r[mshr] == 2'd2) == (sent_r[mshr] || queued[mshr]));
        assert (!(sent_r[mshr] && queued[mshr]));
        if (credited_r[mshr]) assert (sent_r[mshr]);
        if (sent_r[mshr]) assert (miss_page_r[mshr] == u_dut.u_miss.vpn_r[mshr][PAGE_BITS-1:0]);
        if (queued[mshr]) assert (u_dut.u_miss.miss_r.vpn == u_dut.u_miss.vpn_r[mshr]);
        if (u_dut.u_miss.state_r[mshr] != 2'd0) begin
          assert (known_vpn(u_dut.u_miss.vpn_r[mshr]) && u_dut.u_miss.ctx_r[mshr] == ctx_normalize(lookup_ctx));
          for (int other = 0; other < MSHRS; other++) begin
            if (other != mshr && u_dut.u_miss.state_r[other] != 2'd0) begin
              assert (u_dut.u_miss.vpn_r[other] != u_dut.u_miss.vpn_r[mshr]);
            end
          end
        end
        if (u_dut.u_miss.state_r[mshr] == 2'd3) begin
          assert (u_dut.u_miss.result_r[mshr] == translation(u_dut.u_miss.vpn_r[mshr][PAGE_BITS-1:0]));
        end
        if (u_dut.u_miss.flag_clear_r[mshr]) assert (u_dut.u_miss.state_r[mshr] == 2'd1);
      end

      // waiters
      assert (u_dut.u_miss.waiter_free_r == ~u_dut.u_miss.waiter_valid_r);
      assert ((u_dut.u_miss.waiter_flag_r & ~u_dut.u_miss.waiter_valid_r) == '0);
      for (int waiter = 0; waiter < WAITERS; waiter++) begin
        for (int mshr = 0; mshr < MSHRS; mshr++) begin
          assert (u_dut.u_miss.own_ready_r[mshr][waiter] == (u_dut.u_miss.waiter_valid_r[waiter]
              && !u_dut.u_miss.waiter_flag_r[waiter] && u_dut.u_miss.waiter_owner_r[waiter][mshr]));
        end
        if (u_dut.u_miss.waiter_valid_r[waiter]) begin
          assert (32'(u_dut.u_miss.waiter_mshr_r[waiter]) < MSHRS);
          assert (u_dut.u_miss.waiter_owner_r[waiter] == (MSHRS'(1) << u_dut.u_miss.waiter_mshr_r[waiter]));
          assert (u_dut.u_miss.state_r[u_dut.u_miss.waiter_mshr_r[waiter]] != 2'd0);
          assert (32'(u_dut.u_miss.waiter_tag_r[waiter]) < TAGS);
          assert (page_r[u_dut.u_miss.waiter_tag_r[waiter][TAG_BITS-1:0]]
                  == u_dut.u_miss.vpn_r[u_dut.u_miss.waiter_mshr_r[waiter]][PAGE_BITS-1:0]);
          assert (u_dut.u_miss.waiter_offset_r[waiter] == '0);
          assert (u_dut.u_miss.waiter_access_r[waiter] inside {ACCESS_FETCH, ACCESS_LOAD});
          assert (u_dut.u_miss.waiter_priv_s_r[waiter] && !u_dut.u_miss.waiter_sum_r[waiter]
                  && !u_dut.u_miss.waiter_mxr_r[waiter] && !u_dut.u_miss.waiter_vs_mxr_r[waiter]
                  && !u_dut.u_miss.waiter_hlvx_r[waiter]);
          assert (!u_dut.u_miss.waiter_v_r[waiter] && u_dut.u_miss.waiter_s1_paged_r[waiter]
                  && !u_dut.u_miss.waiter_g_paged_r[waiter]);
        end
      end
      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        automatic logic owned = 1'b0;
        automatic logic ready = 1'b0;
        for (int waiter = 0; waiter < WAITERS; waiter++) begin
          if (u_dut.u_miss.waiter_valid_r[waiter] && 32'(u_dut.u_miss.waiter_mshr_r[waiter]) == mshr) begin
            owned = 1'b1;
            if (!u_dut.u_miss.waiter_flag_r[waiter]) ready = 1'b1;
          end
        end
        assert (owned == (u_dut.u_miss.state_r[mshr] != 2'd0));
        if (u_dut.u_miss.state_r[mshr] == 2'd3) assert (ready);
      end
    end
  end

  // COVER
  always @(posedge i_clk) begin
    if (i_rst_n && !start_r) begin
      c_hit : cover (answer_valid && !fill_valid && answer.fault == FAULT_NONE);
      c_fault : cover (answer_valid && answer.fault == FAULT_PAGE);
      c_both_tags : cover (outstanding_r == '1 && answer_valid);
      c_old_fill : cover (fill_valid && fill.epoch != epoch_r);
    end
  end

endmodule
