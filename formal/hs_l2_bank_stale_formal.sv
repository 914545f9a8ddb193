// Stale-answer contract of one L2 bank, proved on the bank alone.
module hs_l2_bank_stale_formal
  import hs_pkg::bank_req_t, hs_pkg::walk_ans_t, hs_pkg::bank_rsp_t, hs_pkg::fill_report_t;
  import hs_pkg::inv_t, hs_pkg::fence_t, hs_pkg::EPOCH_W, hs_pkg::VPN_W, hs_pkg::PPN_W;
  import hs_pkg::ANSWER_AGE_W;
#(
    parameter int unsigned NUM_BANKS  = 2,
    parameter int unsigned SETS       = 2,
    parameter int unsigned WAYS       = 2,
    parameter int unsigned SUPERPAGES = 2,
    parameter int unsigned MISS_DEPTH = 2,
    parameter bit          HELPERS    = 1'b1  // invariants over the bank's registers
) (
    input logic i_clk,

    // free inputs
    input logic                    i_lookup_valid,
    input logic                    i_lookup_other,  // lookup for the other page
    input logic [1:0]              i_lookup_port,
    input logic [1:0]              i_lookup_mshr,
    input logic                    i_lookup_refetch,
    input logic                    i_fill_valid,
    input logic                    i_fill_other,
    input logic                    i_fill_new,      // new frame rather than old one
    input logic [EPOCH_W-1:0]      i_fill_epoch,
    input logic [ANSWER_AGE_W-1:0] i_fill_age,
    input logic [3:0]              i_fill_waiters,
    input logic                    i_miss_ready,
    input logic                    i_inv_valid,
    input logic                    i_inv_has_addr,
    input logic [1:0]              i_inv_addr_pick,  // page, other page, a page of another bank
    input logic                    i_inv_has_asid,
    input logic                    i_inv_asid,
    input logic                    i_watch,
    input logic [25:0]             i_page,           // symbolic page
    input logic [25:0]             i_other_page
);

  import hs_pkg::*;

  localparam logic [PPN_W-1:0] OLD_FRAME = PPN_W'(1);
  localparam logic [PPN_W-1:0] NEW_FRAME = PPN_W'(2);
  localparam logic [PPN_W-1:0] OTHER_FRAME = PPN_W'(3);

  // RESET AND CONSTANTS
  // Both pages belong to bank 0, which is the bank under proof.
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
    assume (i_page != i_other_page && !i_page[0] && !i_other_page[0]);
    if (!start_r) assume (i_page == page_r && i_other_page == other_page_r);
  end

  // DUT
  logic         slot_open;
  bank_req_t    lookup;
  walk_ans_t    fill;
  logic         rsp_valid;
  bank_rsp_t    rsp;
  logic         miss_valid;
  bank_req_t    miss;
  logic         report_valid;
  fill_report_t report;
  inv_t         inv;
  logic         inv_ack;

  hs_l2_bank #(
      .NUM_BANKS (NUM_BANKS),
      .BANK_INDEX(0),
      .SETS      (SETS),
      .WAYS      (WAYS),
      .SUPERPAGES(SUPERPAGES),
      .MISS_DEPTH(MISS_DEPTH)
  ) u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .o_slot_open        (slot_open),
      .o_slot_open_next   (),
      .i_lookup_valid     (i_lookup_valid),
      .i_lookup           (lookup),
      .i_fill_valid       (i_fill_valid),
      .i_fill             (fill),
      .o_rsp_valid        (rsp_valid),
      .o_rsp              (rsp),
      .o_miss_valid       (miss_valid),
      .i_miss_ready       (i_miss_ready),
      .o_miss             (miss),
      .o_fill_report_valid(report_valid),
      .o_fill_report      (report),
      .i_inv_valid        (i_inv_valid),
      .i_inv              (inv),
      .o_inv_ack          (inv_ack)
  );

  // SLOT
  // A lookup or a fill only in a slot offered the cycle before, never both,
  // and nothing in the cycle after a fill without fault.
  logic slot_open_q;
  logic fill_q;

  always @(posedge i_clk) begin
    slot_open_q <= rst_n && slot_open;
    fill_q      <= rst_n && i_fill_valid;
  end

  always_comb begin
    if (!rst_n || !slot_open_q || fill_q) assume (!i_lookup_valid && !i_fill_valid);
    assume (!(i_lookup_valid && i_fill_valid));
  end

  // LOOKUPS
  // One Sv39 context (ASID 0) and two pages.
  ctx_t lookup_ctx;

  always_comb begin
    lookup_ctx         = '0;
    lookup_ctx.s1_mode = MODE_SV39;
  end

  always_comb begin
    lookup              = '0;
    lookup.port         = PORT_W'(i_lookup_port);
    lookup.miss.mshr    = i_lookup_mshr;
    lookup.miss.refetch = i_lookup_refetch;
    lookup.miss.vpn     = VPN_W'(i_lookup_other ? other_page_r : page_r);
    lookup.miss.ctx     = lookup_ctx;
  end

  // FILLS
  // Walk answers of 4 KiB leaves without fault. The page fills with its old
  // or its new frame, the other page with its own.
  always_comb begin
    fill                          = '0;
    fill.epoch                    = i_fill_epoch;
    fill.age                      = i_fill_age;
    fill.tag                      = ctx_tag(lookup_ctx, VPN_W'(i_fill_other ? other_page_r : page_r));
    fill.bank                     = hs_pkg::NUM_BANKS'(1) << (fill.tag.vpn % NUM_BANKS);
    fill.waiters.valid[3:0]       = i_fill_waiters;
    fill.result.fault             = FAULT_NONE;
    fill.result.xlate.level       = LEVEL_4K;
    fill.result.xlate.guest_level = LEVEL_4K;
    fill.result.xlate.ppn         = i_fill_other ? OTHER_FRAME : i_fill_new ? NEW_FRAME : OLD_FRAME;
    fill.result.xlate.s1_perm     = '{r: 1'b1, w: 1'b1, x: 1'b1, u: 1'b0};
    fill.result.xlate.g_perm      = '1;
  end

  // BROADCASTS
  // One broadcast outstanding, epochs step by one from 1 after reset.
  logic               owed_r;
  logic [EPOCH_W-1:0] epoch_r;
  logic [25:0]        inv_page;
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
    case (i_inv_addr_pick)
      2'd0:    inv_page = page_r;
      2'd1:    inv_page = other_page_r;
      default: inv_page = page_r ^ 26'd1;
    endcase
    inv                = '0;
    inv.epoch          = epoch_r + 1'b1;
    inv.fence.kind     = FENCE_SFENCE_VMA;
    inv.fence.has_addr = i_inv_has_addr;
    inv.fence.addr     = {26'(0), inv_page, 12'(0)};
    inv.fence.has_asid = i_inv_has_asid;
    inv.fence.asid     = ASID_W'(i_inv_asid);
    if (!rst_n || owed_r) assume (!i_inv_valid);
  end

  assign covers_page = (!i_inv_has_addr || i_inv_addr_pick == 2'd0) && (!i_inv_has_asid || !i_inv_asid);

  // WATCHED BROADCAST
  // The solver picks one broadcast that covers the page. From then on an old
  // frame reaches the bank only with an epoch older than it, or at the age
  // limit. Every fill under the age limit is at most three broadcasts old
  // when it arrives.
  logic               watch_now;
  logic               watched_r;
  localparam logic [EPOCH_W-1:0] SINCE_MAX = EPOCH_W'(4);

  logic [EPOCH_W-1:0] since_r;  // broadcasts after the watched one, saturating
  logic [EPOCH_W-1:0] fill_distance;
  logic               fill_old;

  assign watch_now     = i_watch && i_inv_valid && covers_page && !watched_r;
  assign fill_distance = epoch_r - i_fill_epoch;
  assign fill_old      = !i_fill_other && !i_fill_new;

  always @(posedge i_clk) begin
    if (!rst_n) begin
      watched_r <= 1'b0;
      since_r   <= '0;
    end else begin
      if (watch_now) watched_r <= 1'b1;
      if (watched_r && i_inv_valid && since_r != SINCE_MAX) since_r <= since_r + 1'b1;
    end
  end

  always_comb begin
    if (i_fill_valid && i_fill_age < ANSWER_AGE_W'(ANSWER_AGE_LIMIT)) begin
      assume (fill_distance <= 3);
      if (watched_r && fill_old) assume (fill_distance > since_r);
    end
  end

  // PROPERTIES
  // From the watched broadcast on, every answer with the old frame carries an
  // epoch older than the broadcast's, and every answer carries the epoch of
  // the last broadcast or the one before.
  logic [EPOCH_W-1:0] rsp_distance;
  logic               rsp_old;

  assign rsp_distance = epoch_r - rsp.epoch;
  assign rsp_old      = rsp_valid && rsp.result.fault == FAULT_NONE && rsp.result.xlate.ppn == OLD_FRAME;

  always @(posedge i_clk) begin
    if (rst_n) begin
      if (rsp_valid) a_recent_epoch : assert (rsp_distance <= 1);
      if (watched_r && rsp_old) a_old_is_older : assert (rsp_distance > since_r);
    end
  end

  // HELPER INVARIANTS
  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned SET_W = $clog2(SETS);

  typedef struct packed {
    logic [VPN_W-SET_W-1:0] vpn;
    level_e                 guest_level;
    logic                   vs_bare;
    logic [ASID_W-1:0]      asid;
    logic [VMID_W-1:0]      vmid;
    logic                   is_global;
    logic [PPN_W-1:0]       ppn;
    perm_t                  s1_perm;
    perm_t                  g_perm;
  } word_t;

  fence_t watch_fence_r;
  logic   acked_r;  // the bank acknowledged the watched broadcast

  always @(posedge i_clk) begin
    if (watch_now) watch_fence_r <= inv.fence;
    if (!rst_n) acked_r <= 1'b0;
    else if (watched_r && inv_ack) acked_r <= 1'b1;
  end

  function automatic word_t page_word(logic [25:0] page, logic [PPN_W-1:0] frame);
    logic [VPN_W-1:0] vpn;
    word_t            word;
    vpn          = VPN_W'(page);
    word         = '0;
    word.vpn     = (VPN_W-SET_W)'(((vpn >> (BANK_W + SET_W)) << BANK_W) | (vpn & VPN_W'(NUM_BANKS - 1)));
    word.ppn     = frame;
    word.s1_perm = '{r: 1'b1, w: 1'b1, x: 1'b1, u: 1'b0};
    word.g_perm  = '1;
    return word;
  endfunction

  function automatic logic [SET_W-1:0] page_set(logic [25:0] page);
    return page[BANK_W+:SET_W];
  endfunction

  function automatic logic known_word(word_t word, int set);
    if (SET_W'(set) == page_set(page_r)
        && (word == page_word(page_r, OLD_FRAME) || word == page_word(page_r, NEW_FRAME))) return 1'b1;
    return SET_W'(set) == page_set(other_page_r) && word == page_word(other_page_r, OTHER_FRAME);
  endfunction

  function automatic logic known_answer(walk_ans_t answer);
    walk_ans_t expected;
    expected                          = '0;
    expected.entry                    = answer.entry;
    expected.epoch                    = answer.epoch;
    expected.age                      = answer.age;
    expected.waiters.valid[3:0]       = answer.waiters.valid[3:0];
    expected.tag                      = ctx_tag(lookup_ctx, answer.tag.vpn);
    expected.bank                     = hs_pkg::NUM_BANKS'(1) << (answer.tag.vpn % NUM_BANKS);
    expected.result.xlate.level       = LEVEL_4K;
    expected.result.xlate.guest_level = LEVEL_4K;
    expected.result.xlate.ppn         = answer.result.xlate.ppn;
    expected.result.xlate.s1_perm     = '{r: 1'b1, w: 1'b1, x: 1'b1, u: 1'b0};
    expected.result.xlate.g_perm      = '1;
    if (answer != expected) return 1'b0;
    if (answer.tag.vpn == VPN_W'(page_r)) return answer.result.xlate.ppn inside {OLD_FRAME, NEW_FRAME};
    return answer.tag.vpn == VPN_W'(other_page_r) && answer.result.xlate.ppn == OTHER_FRAME;
  endfunction

  word_t words[WAYS][SETS];

  for (genvar way = 0; way < WAYS; way++) begin : g_words
    for (genvar set = 0; set < SETS; set++) begin : g_set
      assign words[way][set] = word_t'(u_dut.g_way[way].u_ram.g_flops.mem_r[set]);
    end
  end

  if (HELPERS) begin : g_helpers
    always @(posedge i_clk) begin
      if (rst_n) begin
        assert (epoch_r == u_dut.u_inv_ctrl.epoch_r);
        assert (owed_r == (u_dut.u_inv_ctrl.active_r || u_dut.u_inv_ctrl.ack_r));
        assert (u_dut.u_superpages.valid_r == '0);
        assert (u_dut.u_inv_ctrl.cleanup_r <= 3'd4);
        if (!u_dut.u_inv_ctrl.active_r) begin
          assert (!u_dut.u_inv_ctrl.read_plan_r && !u_dut.u_inv_ctrl.read_r && !u_dut.u_inv_ctrl.compare_r);
        end
        if (u_dut.u_inv_ctrl.ack_r) assert (!u_dut.u_inv_ctrl.active_r);
        if (u_dut.u_inv_ctrl.sweep_begin_r) begin
          assert (u_dut.u_inv_ctrl.active_r && u_dut.u_inv_ctrl.cleanup_r == 3'd3);
          assert (!u_dut.u_inv_ctrl.read_plan_r && !u_dut.u_inv_ctrl.read_r && !u_dut.u_inv_ctrl.compare_r);
        end
        assert (since_r <= SINCE_MAX);
        if (!watched_r) assert (since_r == '0 && !acked_r);
        if (watched_r && !acked_r) assert (since_r == '0 && owed_r);
        if (watched_r && since_r == '0) begin
          assert (u_dut.u_inv_ctrl.fence_r == watch_fence_r && u_dut.u_inv_ctrl.history_valid_r[0]);
        end
        for (int slot = 1; slot < BANK_HISTORY; slot++) begin
          if (watched_r && since_r == EPOCH_W'(slot)) begin
            assert (u_dut.u_inv_ctrl.history_fence_r[slot] == watch_fence_r);
            assert (u_dut.u_inv_ctrl.history_valid_r[slot]);
          end
        end
        if (watched_r) begin
          assert (watch_fence_r.kind == FENCE_SFENCE_VMA && !watch_fence_r.has_vmid);
          assert (!watch_fence_r.has_addr || watch_fence_r.addr == {26'(0), page_r, 12'(0)});
          assert (!watch_fence_r.has_asid || watch_fence_r.asid == '0);
        end
        for (int set = 0; set < SETS; set++) begin
          for (int way = 0; way < WAYS; way++) begin
            if (u_dut.valid_r[set][way]) begin
              assert (known_word(words[way][set], set));
              assert (!u_dut.v_copy_r[set][way] && !u_dut.splintered_r[set][way]);
              if (watched_r && words[way][set].ppn == OLD_FRAME) begin
                assert (!acked_r);
                assert (u_dut.u_inv_ctrl.active_r
                        || (u_dut.clear_r && u_dut.clear_set_r == SET_W'(set) && u_dut.clear_ways_r[way]));
                if (u_dut.u_inv_ctrl.active_r && u_dut.u_inv_ctrl.cleanup_r == 3'd3) begin
                  assert (u_dut.u_inv_ctrl.sweep_sets_r[set]
                          || ((u_dut.u_inv_ctrl.read_plan_r || u_dut.u_inv_ctrl.read_r)
                              && u_dut.u_inv_ctrl.read_set_r == SET_W'(set))
                          || (u_dut.u_inv_ctrl.compare_r && u_dut.u_inv_ctrl.compare_set_r == SET_W'(set))
                          || (u_dut.clear_r && u_dut.clear_set_r == SET_W'(set) && u_dut.clear_ways_r[way]));
                end
              end
            end
          end
        end
        if (u_dut.pending_r) begin
          for (int way = 0; way < WAYS; way++) begin
            if (u_dut.pending_way_r[way]) begin
              assert (known_word(words[way][u_dut.clear_set_r], int'(u_dut.clear_set_r)));
              if (watched_r && words[way][u_dut.clear_set_r].ppn == OLD_FRAME) begin
                assert (!acked_r && u_dut.u_inv_ctrl.active_r);
              end
            end
          end
          assert (!u_dut.pending_v_r && !u_dut.pending_splintered_r);
          assert (u_dut.pending_way_r != 0 && (u_dut.pending_way_r & (u_dut.pending_way_r - 1)) == 0);
        end
        if (u_dut.s1_fill_r || u_dut.s1_fill_write_r) assert (known_answer(u_dut.s1_ans_r));
        if (u_dut.s1_lookup_r) begin
          assert (u_dut.s1_req_r.miss.ctx == lookup_ctx && u_dut.s1_req_r.port < 4);
          assert (u_dut.s1_req_r.miss.vpn == VPN_W'(page_r) || u_dut.s1_req_r.miss.vpn == VPN_W'(other_page_r));
          assert (!u_dut.s1_req_r.miss.prefetch);
        end
      end
    end
  end

  // COVER
  always @(posedge i_clk) begin
    if (rst_n) begin
      c_old_before : cover (watch_now && rsp_old);
      c_new_after : cover (watched_r && since_r == '0 && !owed_r && rsp_valid && rsp.result.xlate.ppn == NEW_FRAME
                           && !rsp.from_walk);
      c_old_fill_late : cover (watched_r && i_fill_valid && fill_old && i_fill_age == '0);
    end
  end

`ifndef SYNTHESIS
  p_recent_epoch :
  assert property (@(posedge i_clk) disable iff (!rst_n) rsp_valid |-> rsp_distance <= 1);
  p_old_is_older :
  assert property (@(posedge i_clk) disable iff (!rst_n) watched_r && rsp_old |-> rsp_distance > since_r);
`endif

endmodule
