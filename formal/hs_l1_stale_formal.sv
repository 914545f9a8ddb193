// Stale-answer contract of one L1 TLB, proved on the L1 alone.
module hs_l1_stale_formal
  import hs_pkg::lookup_req_t, hs_pkg::lookup_rsp_t, hs_pkg::miss_req_t, hs_pkg::l1_fill_t;
  import hs_pkg::inv_t, hs_pkg::fence_t, hs_pkg::EPOCH_W, hs_pkg::VPN_W, hs_pkg::PPN_W;
#(
    parameter int unsigned ENTRIES = 2,
    parameter int unsigned MSHRS   = 1,
    parameter int unsigned CREDITS = 2,
    parameter bit          HELPERS = 1'b1  // invariants over the L1's registers
) (
    input logic i_clk,

    // free inputs
    input logic                   i_lookup_valid,
    input logic                   i_lookup_other,  // lookup for the other page
    input logic [hs_pkg::TAG_W-1:0] i_lookup_tag,
    input logic                   i_credit,
    input logic                   i_fill_valid,
    input logic                   i_fill_new,      // new frame rather than old one
    input logic                   i_fill_from_walk,
    input logic [EPOCH_W-1:0]     i_fill_epoch,
    input logic                   i_inv_valid,
    input logic                   i_inv_has_addr,
    input logic                   i_inv_addr_other,
    input logic                   i_inv_has_asid,
    input logic                   i_inv_asid,
    input logic                   i_watch,
    input logic [25:0]            i_page,          // symbolic page
    input logic [25:0]            i_other_page
);

  import hs_pkg::*;

  localparam logic [PPN_W-1:0] OLD_FRAME = PPN_W'(1);
  localparam logic [PPN_W-1:0] NEW_FRAME = PPN_W'(2);
  localparam logic [PPN_W-1:0] OTHER_FRAME = PPN_W'(3);

  // RESET AND CONSTANTS
  logic        start_r = 1'b1;
  logic        rst_n;
  logic [25:0] page_r;
  logic [25:0] other_page_r;

  always @(posedge i_clk) begin
    start_r      <= 1'b0;
    page_r       <= i_page;
    other_page_r <= i_other_page;
  end

  assign rst_n = !start_r;

  always_comb begin
    assume (i_page != i_other_page);
    if (!start_r) assume (i_page == page_r && i_other_page == other_page_r);
  end

  // DUT
  `include "hs_l1_tlb_dut.svh"

  assign dut_rst_n    = rst_n;
  assign lookup_valid = i_lookup_valid;
  assign miss_credit  = i_credit;
  assign fill_valid   = i_fill_valid;
  assign inv_valid    = i_inv_valid;

  // LOOKUPS
  // One Sv39 context (ASID 0, S mode, loads) and two pages. A lookup is held
  // until taken.
  logic        lookup_hold_r;
  lookup_req_t lookup_q;

  always_comb begin
    lookup                  = '0;
    lookup.tag              = i_lookup_tag;
    lookup.vaddr[37:12]     = i_lookup_other ? i_other_page : i_page;
    lookup.access           = ACCESS_LOAD;
    lookup.priv_s           = 1'b1;
    lookup.ctx.s1_mode      = MODE_SV39;
  end

  always @(posedge i_clk) begin
    lookup_hold_r <= rst_n && i_lookup_valid && !lookup_ready;
    lookup_q      <= lookup;
  end

  always_comb begin
    if (lookup_hold_r) assume (i_lookup_valid && lookup == lookup_q);
  end

  // CREDITS
  // The scheduler returns one credit per miss taken, at any later time.
  logic [2:0] credits_owed_r;

  always @(posedge i_clk) begin
    if (!rst_n) credits_owed_r <= '0;
    else credits_owed_r <= credits_owed_r + 3'(miss_valid) - 3'(i_credit);
  end

  always_comb begin
    if (!rst_n || credits_owed_r == '0) assume (!i_credit);
  end

  // FILLS
  // One fill per miss sent, for the page of that miss, at least a cycle
  // later. The watched page fills with its old or its new frame.
  logic             miss_open_r;
  logic [VPN_W-1:0] miss_vpn_r;
  logic             fill_watched;
  logic             fill_old;

  always @(posedge i_clk) begin
    if (!rst_n) miss_open_r <= 1'b0;
    else if (miss_valid) miss_open_r <= 1'b1;
    else if (i_fill_valid) miss_open_r <= 1'b0;
    if (miss_valid) miss_vpn_r <= miss.vpn;
  end

  assign fill_watched = miss_vpn_r == VPN_W'(page_r);
  assign fill_old     = fill_watched && !i_fill_new;

  always_comb begin
    fill                            = '0;
    fill.epoch                      = i_fill_epoch;
    fill.from_walk                  = i_fill_from_walk;
    fill.result.fault               = FAULT_NONE;
    fill.result.xlate.level         = LEVEL_4K;
    fill.result.xlate.guest_level   = LEVEL_4K;
    fill.result.xlate.ppn           = !fill_watched ? OTHER_FRAME : i_fill_new ? NEW_FRAME : OLD_FRAME;
    fill.result.xlate.s1_perm       = '{r: 1'b1, w: 1'b1, x: 1'b1, u: 1'b0};
    fill.result.xlate.g_perm        = '1;
    if (!rst_n || !miss_open_r) assume (!i_fill_valid);
  end

  // BROADCASTS
  // One broadcast outstanding, epochs step by one from 1 after reset. Fences
  // are SFENCE.VMA with or without an address of either page and an ASID of
  // 0 or 1.
  logic               owed_r;
  logic [EPOCH_W-1:0] epoch_r;
  logic               covers_page;

  always @(posedge i_clk) begin
    if (!rst_n) begin
      owed_r  <= 1'b0;
      epoch_r <= '0;
    end else begin
      if (i_inv_valid) owed_r <= 1'b1;
      else if (inv_ack) owed_r <= 1'b0;
      if (i_inv_valid) epoch_r <= epoch_r + 1'b1;
    end
  end

  always_comb begin
    inv                = '0;
    inv.epoch          = epoch_r + 1'b1;
    inv.fence.kind     = FENCE_SFENCE_VMA;
    inv.fence.has_addr = i_inv_has_addr;
    inv.fence.addr     = {26'(0), i_inv_addr_other ? other_page_r : page_r, 12'(0)};
    inv.fence.has_asid = i_inv_has_asid;
    inv.fence.asid     = ASID_W'(i_inv_asid);
    if (!rst_n || owed_r) assume (!i_inv_valid);
  end

  assign covers_page = (!i_inv_has_addr || !i_inv_addr_other) && (!i_inv_has_asid || !i_inv_asid);

  // WATCHED BROADCAST
  // The solver picks one broadcast that covers the page. From the next cycle
  // on, an old frame reaches the L1 only with an epoch older than it.
  logic               watch_now;
  logic               watched_r;
  logic               acked_r;
  localparam logic [EPOCH_W-1:0] SINCE_MAX = EPOCH_W'(3);

  logic [EPOCH_W-1:0] since_r;  // broadcasts after the watched one, saturating
  logic [EPOCH_W-1:0] fill_age;

  assign watch_now = i_watch && i_inv_valid && covers_page && !watched_r;
  assign fill_age  = epoch_r - i_fill_epoch;

  always @(posedge i_clk) begin
    if (!rst_n) begin
      watched_r <= 1'b0;
      acked_r   <= 1'b0;
      since_r   <= '0;
    end else begin
      if (watch_now) watched_r <= 1'b1;
      if (watched_r && inv_ack) acked_r <= 1'b1;
      if (watched_r && i_inv_valid && since_r != SINCE_MAX) since_r <= since_r + 1'b1;
    end
  end

  always_comb begin
    if (watched_r && i_fill_valid && fill_old) assume (fill_age > since_r);
    if (i_fill_valid) assume (fill_age <= 2);
  end

  // PROPERTY
  // After its acknowledge of the watched broadcast the L1 answers no lookup
  // with the old frame.
  logic answer_old;

  assign answer_old = answer_valid && answer.fault == FAULT_NONE && answer.ppn == OLD_FRAME;

  always @(posedge i_clk) begin
    if (rst_n && acked_r) a_no_old_answer : assert (!answer_old);
  end

  // HELPER INVARIANTS
  // Nothing in the L1 holds the old frame once the watched broadcast has been
  // applied, apart from fills judged in its arrival cycle.
  logic inv_applied_r;

  always @(posedge i_clk) begin
    if (!rst_n) inv_applied_r <= 1'b0;
    else if (watched_r) inv_applied_r <= 1'b1;
  end

  fence_t watch_fence_r;

  always @(posedge i_clk) begin
    if (watch_now) watch_fence_r <= inv.fence;
  end

  // Translations the environment can give: the old or new frame for the
  // page, the other frame for the other page, every one a 4 KiB leaf.
  function automatic logic known_xlate(logic [VPN_W-1:0] vpn, xlate_t xlate);
    xlate_t expected;
    expected         = '0;
    expected.s1_perm = '{r: 1'b1, w: 1'b1, x: 1'b1, u: 1'b0};
    expected.g_perm  = '1;
    if (vpn == VPN_W'(page_r)) begin
      expected.ppn = xlate.ppn;
      return xlate == expected && (xlate.ppn == OLD_FRAME || xlate.ppn == NEW_FRAME);
    end
    expected.ppn = OTHER_FRAME;
    return xlate == expected && vpn == VPN_W'(other_page_r);
  endfunction

  function automatic logic known_tag(entry_tag_t tag);
    return tag.v == 1'b0 && tag.vs_bare == 1'b0 && tag.asid == '0 && tag.vmid == '0
        && (tag.vpn == VPN_W'(page_r) || tag.vpn == VPN_W'(other_page_r));
  endfunction

  ctx_t lookup_ctx;

  always_comb begin
    lookup_ctx         = '0;
    lookup_ctx.s1_mode = MODE_SV39;
  end

  if (HELPERS) begin : g_helpers
    always @(posedge i_clk) begin
      if (rst_n) begin
        assert (epoch_r == u_dut.u_miss.u_history.epoch_r);
        assert (owed_r == (u_dut.inv_valid_r || u_dut.ack_r));
        assert (32'(credits_owed_r) + 32'(u_dut.u_miss.credit_r) + 32'(miss_valid) == CREDITS);
        assert (since_r <= SINCE_MAX);
        if (!watched_r) assert (since_r == '0);
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (u_dut.u_array.valid_r[entry]) begin
            assert (known_tag(u_dut.u_array.tag_r[entry]));
            assert (known_xlate(u_dut.u_array.tag_r[entry].vpn, u_dut.u_array.xlate_r[entry]));
          end
        end
        if (!u_dut.u_miss.free_r[0]) begin
          assert (u_dut.u_miss.ctx_r[0] == lookup_ctx);
          assert (u_dut.u_miss.vpn_r[0] == VPN_W'(page_r) || u_dut.u_miss.vpn_r[0] == VPN_W'(other_page_r));
        end
        if (u_dut.u_miss.held_r[0]) begin
          assert (known_xlate(u_dut.u_miss.vpn_r[0], u_dut.u_miss.result_r[0].xlate));
          assert (u_dut.u_miss.result_r[0].fault == FAULT_NONE);
        end
        if (u_dut.u_miss.install_valid_r) begin
          assert (known_tag(u_dut.u_miss.install_tag_r));
          assert (known_xlate(u_dut.u_miss.install_tag_r.vpn, u_dut.u_miss.install_xlate_r));
        end
        if (u_dut.s1_valid_r) begin
          assert (u_dut.s1_req_r.ctx == lookup_ctx && u_dut.s1_ctx_r == lookup_ctx);
          assert (u_dut.s1_vpn_r == u_dut.s1_req_r.vaddr[12+:VPN_W]);
          assert (u_dut.s1_req_r.vaddr[11:0] == '0 && u_dut.s1_req_r.vaddr[63:38] == '0);
          assert (u_dut.s1_vpn_r == VPN_W'(page_r) || u_dut.s1_vpn_r == VPN_W'(other_page_r));
          assert (u_dut.s1_req_r.access == ACCESS_LOAD && u_dut.s1_req_r.priv_s && !u_dut.s1_req_r.prefetch);
          assert (!u_dut.s1_req_r.sum && !u_dut.s1_req_r.mxr && !u_dut.s1_req_r.vs_mxr && !u_dut.s1_req_r.hlvx);
        end
        if (u_dut.replay_valid_r) begin
          assert (u_dut.replay_req_r.ctx == lookup_ctx);
          assert (u_dut.replay_req_r.vaddr[12+:VPN_W] == VPN_W'(page_r) || u_dut.replay_req_r.vaddr[12+:VPN_W] == VPN_W'(other_page_r));
          assert (u_dut.replay_req_r.vaddr[11:0] == '0 && u_dut.replay_req_r.vaddr[63:38] == '0);
          assert (u_dut.replay_req_r.access == ACCESS_LOAD && u_dut.replay_req_r.priv_s && !u_dut.replay_req_r.prefetch);
          assert (!u_dut.replay_req_r.sum && !u_dut.replay_req_r.mxr && !u_dut.replay_req_r.vs_mxr && !u_dut.replay_req_r.hlvx);
        end
        assert ((miss_open_r || miss_valid) == (u_dut.u_miss.state_r[0] == 2'd2));
        assert (u_dut.u_miss.wait_r[0] == (u_dut.u_miss.state_r[0] == 2'd2));
        assert (u_dut.u_miss.held_r[0] == (u_dut.u_miss.state_r[0] == 2'd3));
        assert (u_dut.u_miss.free_r[0] == (u_dut.u_miss.state_r[0] == 2'd0));
        if (miss_valid) assert (miss.vpn == u_dut.u_miss.vpn_r[0] && miss.mshr == '0);
        if (miss_open_r) assert (miss_vpn_r == u_dut.u_miss.vpn_r[0]);
        if (acked_r) assert (inv_applied_r);
        if (inv_applied_r) assert (watched_r);
        if (watched_r && !inv_applied_r) assert (u_dut.inv_valid_r && since_r == '0);
        if (inv_applied_r && !acked_r) assert (u_dut.ack_r && since_r == '0);
        if (watched_r && since_r < EPOCH_W'(L1_HISTORY)) begin
          assert (u_dut.u_miss.u_history.history_valid_r[since_r]);
          assert (u_dut.u_miss.u_history.history_fence_r[since_r] == watch_fence_r);
        end
        if (watched_r) begin
          assert (watch_fence_r.kind == FENCE_SFENCE_VMA && !watch_fence_r.has_vmid);
          assert (!watch_fence_r.has_addr || watch_fence_r.addr == {26'(0), page_r, 12'(0)});
          assert (!watch_fence_r.has_asid || watch_fence_r.asid == '0);
        end
      end
      if (rst_n && inv_applied_r) begin
        if (u_dut.answer_valid_r) assert (u_dut.answer_r.ppn != OLD_FRAME || u_dut.answer_r.fault != FAULT_NONE);
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (u_dut.u_array.valid_r[entry]) assert (u_dut.u_array.xlate_r[entry].ppn != OLD_FRAME);
        end
        for (int mshr = 0; mshr < MSHRS; mshr++) begin
          if (u_dut.u_miss.state_r[mshr] == 2'd3)
            assert (u_dut.u_miss.result_r[mshr].xlate.ppn != OLD_FRAME);
        end
        if (u_dut.u_miss.install_valid_r)
          a_install_new : assert (u_dut.u_miss.install_xlate_r.ppn != OLD_FRAME);
      end
    end
  end

  // COVER
  logic old_seen_r;  // an old answer left before the watched broadcast

  always @(posedge i_clk) begin
    if (!rst_n) old_seen_r <= 1'b0;
    else if (answer_old && !watched_r) old_seen_r <= 1'b1;
  end

  always @(posedge i_clk) begin
    if (rst_n) begin
      c_acked : cover (acked_r && answer_valid && answer.ppn == NEW_FRAME);
      c_old_before : cover (watched_r && answer_old);
      c_old_fill_late : cover (acked_r && i_fill_valid && fill_old);
      c_new_after_old : cover (acked_r && old_seen_r && answer_valid && answer.ppn == NEW_FRAME);
    end
  end

`ifndef SYNTHESIS
  p_no_old_answer :
  assert property (@(posedge i_clk) disable iff (!rst_n) acked_r |-> !answer_old);
`endif

endmodule
