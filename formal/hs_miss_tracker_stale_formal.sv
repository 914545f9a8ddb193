// Stale-answer contract of the miss tracker, proved on the tracker alone.
module hs_miss_tracker_stale_formal
  import hs_pkg::bank_req_t, hs_pkg::walk_req_t, hs_pkg::walk_done_t, hs_pkg::walk_ans_t;
  import hs_pkg::fill_report_t, hs_pkg::inv_t, hs_pkg::fence_t, hs_pkg::PORT_W, hs_pkg::MSHR_W;
  import hs_pkg::TRACKER_W, hs_pkg::EPOCH_W, hs_pkg::VPN_W, hs_pkg::PPN_W, hs_pkg::ANSWER_AGE_W;
#(
    parameter  int unsigned NUM_BANKS     = 2,
    parameter  int unsigned ENTRIES       = 2,
    parameter  int unsigned PENDING_DEPTH = 2,
    parameter  int unsigned NUM_PORTS     = 4,
    parameter  int unsigned NUM_MSHRS     = 2,
    parameter  bit          HELPERS       = 1'b1,  // invariants over the tracker's registers
    localparam int unsigned BANK_W        = $clog2(NUM_BANKS),
    localparam int unsigned PAGE_W        = BANK_W + 1,  // two pages per bank
    localparam int unsigned PORT_SEL_W    = $clog2(NUM_PORTS),
    localparam int unsigned MSHR_SEL_W    = (NUM_MSHRS > 1) ? $clog2(NUM_MSHRS) : 1
) (
    input logic i_clk,

    // free inputs
    input logic [NUM_BANKS-1:0]                 i_miss_valid,
    input logic [NUM_BANKS-1:0][PORT_SEL_W-1:0] i_miss_port,
    input logic [NUM_BANKS-1:0][MSHR_SEL_W-1:0] i_miss_mshr,
    input logic [NUM_BANKS-1:0]                 i_miss_page,  // page bit above the bank bits
    input logic                                 i_walk_req_ready,
    input logic                                 i_walk_done_valid,
    input logic [TRACKER_W-1:0]                 i_walk_done_entry,
    input logic                                 i_walk_done_new,  // new frame rather than old one
    input logic                                 i_walk_ans_ready,
    input logic                                 i_report_dropped,
    input logic                                 i_inv_valid,
    input logic                                 i_inv_has_addr,
    input logic [PAGE_W-1:0]                    i_inv_page,
    input logic                                 i_inv_has_asid,
    input logic                                 i_inv_asid,
    input logic                                 i_watch,
    input logic [PAGE_W-1:0]                    i_page  // symbolic page
);

  import hs_pkg::*;

  localparam int unsigned SLOTS = NUM_PORTS * NUM_MSHRS;  // one per L1 MSHR
  localparam int unsigned CAPACITY = ENTRIES + PENDING_DEPTH;
  localparam int unsigned REPORT_DELAY = 3;  // take, fill at the bank, report two cycles later
  localparam logic [PPN_W-1:0] OLD_FRAME = PPN_W'(1);
  localparam logic [PPN_W-1:0] NEW_FRAME = PPN_W'(2);
  localparam logic [PPN_W-1:0] OTHER_FRAME = PPN_W'(3);
  localparam logic [ANSWER_AGE_W-1:0] AGE_LIMIT = ANSWER_AGE_W'(ANSWER_AGE_LIMIT);

  // RESET AND CONSTANTS
  logic              start_r = 1'b1;
  logic              rst_n;
  logic [PAGE_W-1:0] page_r;

  always @(posedge i_clk) begin
    start_r <= 1'b0;
    page_r  <= i_page;
  end

  assign rst_n = !start_r;

  always_comb begin
    if (!start_r) assume (i_page == page_r);
  end

  // DUT
  inv_t inv;
  logic inv_valid;

  `include "hs_miss_tracker_dut.svh"

  assign dut_rst_n = rst_n;
  assign inv_valid = i_inv_valid;

  // BANK MISSES
  // One context (ASID 0, Sv39 with a zero root) and four pages, the low page
  // bits naming the bank.
  logic [NUM_BANKS-1:0][PAGE_W-1:0] miss_page;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      miss_page[bank]                 = {i_miss_page[bank], BANK_W'(bank)};
      miss[bank]                      = '0;
      miss[bank].port                 = PORT_W'(i_miss_port[bank]);
      miss[bank].miss.mshr            = MSHR_W'(i_miss_mshr[bank]);
      miss[bank].miss.vpn[PAGE_W-1:0] = miss_page[bank];
      miss[bank].miss.ctx.s1_mode     = MODE_SV39;
    end
  end

  // L1 MSHRS
  // A slot per port and MSHR: free, offered by its bank, waiting for its
  // answer, or named in an answer whose fill report is due. A bank holds its
  // miss until ready, offers one only for a free MSHR and never beyond the
  // tracker's capacity.
  typedef enum logic [1:0] {
    SLOT_FREE     = 2'd0,
    SLOT_QUEUED   = 2'd1,
    SLOT_WAITING  = 2'd2,
    SLOT_ANSWERED = 2'd3
  } slot_e;

  slot_e [SLOTS-1:0]                slot_r;
  logic  [SLOTS-1:0][TRACKER_W-1:0] slot_entry_r;

  function automatic int unsigned slot_of(logic [PORT_SEL_W-1:0] port, logic [MSHR_SEL_W-1:0] mshr);
    return int'(port) * NUM_MSHRS + int'(mshr);
  endfunction

  logic      [NUM_BANKS-1:0] miss_hold_q;
  bank_req_t [NUM_BANKS-1:0] miss_q;
  logic      [NUM_BANKS-1:0] offer_new;
  logic      [NUM_BANKS-1:0] miss_fire;
  int unsigned               busy_slots;

  assign miss_fire = i_miss_valid & miss_ready;

  always @(posedge i_clk) begin
    miss_hold_q <= rst_n ? i_miss_valid & ~miss_ready : '0;
    miss_q      <= miss;
  end

  always_comb begin
    busy_slots = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      busy_slots = busy_slots + 32'(slot_r[slot] != SLOT_FREE);
    end
    if (!rst_n) assume (i_miss_valid == '0);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      offer_new[bank] = i_miss_valid[bank] && !miss_hold_q[bank];
      if (miss_hold_q[bank]) assume (i_miss_valid[bank] && miss[bank] == miss_q[bank]);
      if (offer_new[bank]) assume (slot_r[slot_of(i_miss_port[bank], i_miss_mshr[bank])] == SLOT_FREE);
    end
    if (offer_new[0] && offer_new[1]) begin
      assume (i_miss_port[0] != i_miss_port[1]);
      assume (busy_slots + 2 <= CAPACITY);
    end else if (|offer_new) begin
      assume (busy_slots + 1 <= CAPACITY);
    end
  end

  // BROADCASTS
  // At least two cycles apart, epochs stepping by one from 1 after reset.
  // Fences are SFENCE.VMA with or without the address of one of the pages
  // and an ASID of 0 or 1.
  logic               inv_q;
  logic [EPOCH_W-1:0] epoch_r;
  logic               covers_page;

  always @(posedge i_clk) begin
    if (!rst_n) begin
      inv_q   <= 1'b0;
      epoch_r <= '0;
    end else begin
      inv_q <= i_inv_valid;
      if (i_inv_valid) epoch_r <= epoch_r + 1'b1;
    end
  end

  always_comb begin
    inv                            = '0;
    inv.epoch                      = epoch_r + 1'b1;
    inv.fence.kind                 = FENCE_SFENCE_VMA;
    inv.fence.has_addr             = i_inv_has_addr;
    inv.fence.addr[12+:PAGE_W]     = i_inv_page;
    inv.fence.has_asid             = i_inv_has_asid;
    inv.fence.asid                 = ASID_W'(i_inv_asid);
    if (!rst_n || inv_q) assume (!i_inv_valid);
  end

  assign covers_page = (!i_inv_has_addr || i_inv_page == page_r) && (!i_inv_has_asid || !i_inv_asid);

  // WATCHED BROADCAST
  localparam logic [EPOCH_W-1:0] SINCE_MAX = EPOCH_W'(3);

  logic               watch_now;
  logic               watched_r;
  logic [EPOCH_W-1:0] since_r;  // broadcasts after the watched one, saturating
  fence_t             watch_fence_r;

  assign watch_now = i_watch && i_inv_valid && covers_page && !watched_r;

  always @(posedge i_clk) begin
    if (!rst_n) begin
      watched_r <= 1'b0;
      since_r   <= '0;
    end else begin
      if (watch_now) watched_r <= 1'b1;
      if (watched_r && i_inv_valid && since_r != SINCE_MAX) since_r <= since_r + 1'b1;
    end
    if (watch_now) watch_fence_r <= inv.fence;
  end

  // WALKER POOL
  // A walk ends once, for an entry that was sent to walk, with the page of
  // its request. A walk-done carries the pool's epoch, which is the last
  // broadcast's, and from the cycle after the watched broadcast it never has
  // the old frame (pool contract).
  logic [ENTRIES-1:0]             walking_r;
  logic [ENTRIES-1:0][PAGE_W-1:0] walk_page_r;
  logic                           walk_fire;
  logic                           done_watched;  // the walk-done is for the page

  assign walk_fire    = walk_req_valid && i_walk_req_ready;
  assign done_watched = walk_page_r[i_walk_done_entry[0+:$clog2(ENTRIES)]] == page_r;

  always_comb begin
    walk_done                               = '0;
    walk_done.entry                         = i_walk_done_entry;
    walk_done.epoch                         = epoch_r;
    walk_done.result.fault                  = FAULT_NONE;
    walk_done.result.xlate.level            = LEVEL_4K;
    walk_done.result.xlate.guest_level      = LEVEL_4K;
    walk_done.result.xlate.ppn              = !done_watched ? OTHER_FRAME : i_walk_done_new ? NEW_FRAME : OLD_FRAME;
    walk_done.result.xlate.s1_perm          = '{r: 1'b1, w: 1'b1, x: 1'b1, u: 1'b0};
    walk_done.result.xlate.g_perm           = '1;
    if (i_walk_done_valid) begin
      assume (32'(i_walk_done_entry) < ENTRIES && walking_r[i_walk_done_entry[0+:$clog2(ENTRIES)]] && rst_n);
      if (watched_r && done_watched) assume (i_walk_done_new);
    end
  end

  always @(posedge i_clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (!rst_n) begin
        walking_r[entry] <= 1'b0;
      end else if (walk_fire && walk_req.entry == TRACKER_W'(entry)) begin
        walking_r[entry]   <= 1'b1;
        walk_page_r[entry] <= walk_req.vpn[PAGE_W-1:0];
      end else if (i_walk_done_valid && i_walk_done_entry == TRACKER_W'(entry)) begin
        walking_r[entry] <= 1'b0;
      end
    end
  end

  // SCHEDULER AND BANKS
  // The scheduler takes an answer when it likes, and the answer's bank
  // reports the fill three cycles after the take, dropped or written.
  logic                                   take;
  logic [REPORT_DELAY-1:0]                report_pipe_r;
  logic [REPORT_DELAY-1:0][TRACKER_W-1:0] report_entry_r;
  logic [REPORT_DELAY-1:0][BANK_W-1:0]    report_bank_r;
  logic                                   report_now;
  logic [TRACKER_W-1:0]                   report_entry;

  assign take = walk_ans_valid && i_walk_ans_ready;

  always @(posedge i_clk) begin
    if (!rst_n) report_pipe_r <= '0;
    else report_pipe_r <= {report_pipe_r[REPORT_DELAY-2:0], take};
    report_entry_r <= {report_entry_r[REPORT_DELAY-2:0], walk_ans.entry};
    report_bank_r  <= {report_bank_r[REPORT_DELAY-2:0], walk_ans.tag.vpn[BANK_W-1:0]};
  end

  assign report_now   = report_pipe_r[REPORT_DELAY-1] && rst_n;
  assign report_entry = report_entry_r[REPORT_DELAY-1];

  always_comb begin
    report       = '0;
    report_valid = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      report[bank].entry   = report_entry;
      report[bank].dropped = i_report_dropped;
      report_valid[bank]   = report_now && report_bank_r[REPORT_DELAY-1] == BANK_W'(bank);
    end
  end

  always @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!rst_n) begin
        slot_r[slot] <= SLOT_FREE;
      end else begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (offer_new[bank] && slot_of(i_miss_port[bank], i_miss_mshr[bank]) == slot) slot_r[slot] <= SLOT_QUEUED;
          if (miss_fire[bank] && slot_of(i_miss_port[bank], i_miss_mshr[bank]) == slot) slot_r[slot] <= SLOT_WAITING;
        end
        if (take && walk_ans.waiters.valid[slot/NUM_MSHRS]
            && walk_ans.waiters.mshr[slot/NUM_MSHRS] == MSHR_W'(slot % NUM_MSHRS)
            && slot_r[slot] == SLOT_WAITING) begin
          slot_r[slot]       <= SLOT_ANSWERED;
          slot_entry_r[slot] <= walk_ans.entry;
        end
        if (report_now && slot_r[slot] == SLOT_ANSWERED && slot_entry_r[slot] == report_entry) begin
          slot_r[slot] <= i_report_dropped ? SLOT_WAITING : SLOT_FREE;
        end
      end
    end
  end

  // PROPERTIES
  // An answer under the age limit is offered at most two broadcasts old, and
  // after the watched broadcast one with the old frame is offered only with
  // an epoch older than it.
  logic [EPOCH_W-1:0] answer_distance;
  logic               answer_young;
  logic               answer_old;

  assign answer_distance = epoch_r - walk_ans.epoch;
  assign answer_young    = walk_ans.age < AGE_LIMIT;
  assign answer_old      = walk_ans.result.fault == FAULT_NONE && walk_ans.result.xlate.ppn == OLD_FRAME;

  always @(posedge i_clk) begin
    if (rst_n && walk_ans_valid && answer_young) begin
      a_answer_recent : assert (answer_distance <= 2);
      if (watched_r && answer_old) a_old_is_older : assert (answer_distance > since_r);
    end
  end

  // HELPER INVARIANTS
  // Every held answer is behind the broadcasts by exactly its age, unless a
  // broadcast covered it, and one with the old frame is for the page.
  logic [ENTRIES-1:0] old_r;  // the entry's walk ended with the old frame

  always @(posedge i_clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (i_walk_done_valid && i_walk_done_entry == TRACKER_W'(entry)) begin
        old_r[entry] <= done_watched && !i_walk_done_new;
      end
    end
  end

  // Every miss held in the intake and the pending queue is one the banks
  // could send.
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [MSHR_W-1:0] mshr;
    logic [VPN_W-1:0]  vpn;
    ctx_t              ctx;
  } held_miss_t;

  function automatic logic known_miss(held_miss_t held);
    return held.vpn[VPN_W-1:PAGE_W] == '0 && held.ctx == miss[0].miss.ctx && 32'(held.port) < NUM_PORTS
        && 32'(held.mshr) < NUM_MSHRS;
  endfunction

  // The pending words are not reset. They start as misses the banks could
  // send, which changes nothing, because a word is read only after a write.
  always_comb begin
    for (int word = 0; word < PENDING_DEPTH; word++) begin
      if (start_r) assume (known_miss(held_miss_t'(u_dut.u_pending.mem_r[word])));
    end
  end

  if (HELPERS) begin : g_helpers
    always @(posedge i_clk) begin
      if (rst_n) begin
        if (u_dut.compare_valid_r) assert (known_miss(held_miss_t'(u_dut.compare_miss_r)));
        if (u_dut.new_valid_r) assert (known_miss(held_miss_t'(u_dut.new_miss_r)));
        if (u_dut.u_pending.head_valid_r) assert (known_miss(held_miss_t'(u_dut.u_pending.head_r)));
        if (u_dut.u_pending.next_valid_r) assert (known_miss(held_miss_t'(u_dut.u_pending.next_r)));

        if (walk_req_valid) assert (32'(walk_req.entry) < ENTRIES);
        if (walk_req_valid) assert (u_dut.walk_req_key == u_dut.key_r[walk_req.entry[0+:$clog2(ENTRIES)]]);
        assert ((u_dut.walk_pick_r & (u_dut.walk_pick_r - 1'b1)) == '0);
        assert ((u_dut.free_pick_r & (u_dut.free_pick_r - 1'b1)) == '0);
        if (u_dut.answer_valid_r) assert (u_dut.answer_onehot_r == ENTRIES'(1) << u_dut.answer_entry_r);
        if (u_dut.answer_valid_r) assert (32'(u_dut.answer_entry_r) < ENTRIES);
        if (u_dut.answer_valid_r) begin
          assert (u_dut.answer_tag_r == ctx_tag(u_dut.key_r[u_dut.answer_entry_r[0+:$clog2(ENTRIES)]].ctx,
                                                u_dut.key_r[u_dut.answer_entry_r[0+:$clog2(ENTRIES)]].vpn));
        end
        for (int stage = 0; stage < REPORT_DELAY; stage++) begin
          if (report_pipe_r[stage]) begin
            assert (32'(report_entry_r[stage]) < ENTRIES);
            assert (u_dut.state_r[report_entry_r[stage][0+:$clog2(ENTRIES)]] == 3'd6);
            assert (report_bank_r[stage] == u_dut.key_r[report_entry_r[stage][0+:$clog2(ENTRIES)]].vpn[BANK_W-1:0]);
            for (int later = 0; later < stage; later++) begin
              if (report_pipe_r[later]) assert (report_entry_r[later] != report_entry_r[stage]);
            end
          end
        end
        for (int word = 0; word < PENDING_DEPTH; word++) begin
          assert (known_miss(held_miss_t'(u_dut.u_pending.mem_r[word])));
          for (int other = 0; other < PENDING_DEPTH; other++) begin
            if (other != word && u_dut.u_pending.stored_r[word] && u_dut.u_pending.stored_r[other])
              assert (u_dut.u_pending.u_age.older_r[word][other] != u_dut.u_pending.u_age.older_r[other][word]);
          end
        end
      end
    end

    always @(posedge i_clk) begin
      if (rst_n) begin
        assert (since_r <= SINCE_MAX);
        if (!watched_r) assert (since_r == '0);
        if (watched_r) begin
          assert (watch_fence_r.kind == FENCE_SFENCE_VMA && !watch_fence_r.has_vmid && watch_fence_r.addr[63:12+PAGE_W] == '0);
          assert (!watch_fence_r.has_addr || watch_fence_r.addr[12+:PAGE_W] == page_r);
          assert (watch_fence_r.addr[11:0] == '0 && (!watch_fence_r.has_asid || watch_fence_r.asid == '0));
        end
        assert (inv_q == u_dut.u_answer_age.u_snoop.inv_valid_r);
        if (inv_q) assert (u_dut.u_answer_age.u_snoop.inv_r.epoch == epoch_r);
        for (int entry = 0; entry < ENTRIES; entry++) begin
          assert (u_dut.state_r[entry] <= 3'd6);
          assert ((u_dut.state_r[entry] == 3'd3) == walking_r[entry]);
          assert ((u_dut.state_r[entry] == 3'd2) == (walk_req_valid && walk_req.entry == TRACKER_W'(entry)));
          assert ((u_dut.state_r[entry] == 3'd5) == (u_dut.answer_valid_r && u_dut.answer_entry_r == TRACKER_W'(entry)));
          if (u_dut.walk_pick_r[entry]) assert (u_dut.state_r[entry] == 3'd1);
          if (u_dut.free_pick_r[entry]) assert (u_dut.state_r[entry] == 3'd0);
          if (u_dut.offerable_r[entry]) assert (u_dut.state_r[entry] == 3'd4);
          if (u_dut.state_r[entry] == 3'd6) begin
            assert ((report_pipe_r[0] && report_entry_r[0] == TRACKER_W'(entry))
                    || (report_pipe_r[1] && report_entry_r[1] == TRACKER_W'(entry))
                    || (report_pipe_r[2] && report_entry_r[2] == TRACKER_W'(entry)));
          end
          if (u_dut.state_r[entry] != 3'd0) begin
            assert (u_dut.key_r[entry].vpn[VPN_W-1:PAGE_W] == '0);
            assert (u_dut.key_r[entry].ctx == hs_pkg::ctx_normalize(miss[0].miss.ctx));
          end
          if (walking_r[entry]) assert (walk_page_r[entry] == u_dut.key_r[entry].vpn[PAGE_W-1:0]);
          if (u_dut.state_r[entry] >= 3'd4) begin
            assert (!u_dut.u_answer_age.u_snoop.fault_r[entry] && !u_dut.u_answer_age.u_snoop.global_r[entry]);
            assert (u_dut.u_answer_age.u_snoop.level_r[entry] == LEVEL_4K && u_dut.u_answer_age.u_snoop.guest_level_r[entry] == LEVEL_4K);
            if (old_r[entry]) assert (u_dut.key_r[entry].vpn[PAGE_W-1:0] == page_r);
            assert (u_dut.u_results.g_flops.mem_r[entry][0+:$bits(walk_result_t)]
                    == {FAULT_NONE, 1'b0, 1'b0, GPA_W'(0), LEVEL_4K, LEVEL_4K, 1'b0,
                        old_r[entry] ? OLD_FRAME : u_dut.key_r[entry].vpn[PAGE_W-1:0] == page_r ? NEW_FRAME : OTHER_FRAME,
                        4'b1110, 4'b1111});
          end
          if (u_dut.state_r[entry] >= 3'd4 && u_dut.age_r[entry] < AGE_LIMIT) begin
            assert (epoch_r - u_dut.u_answer_age.u_snoop.epoch_r[entry] == EPOCH_W'(u_dut.age_r[entry]));
            assert (32'(u_dut.age_r[entry]) == 32'(u_dut.u_answer_age.u_snoop.inv_valid_r) + 32'(u_dut.u_answer_age.u_snoop.hit_r[entry]));
            if (watched_r && old_r[entry]) assert (epoch_r - u_dut.u_answer_age.u_snoop.epoch_r[entry] > since_r);
          end
        end
        if (u_dut.answer_valid_r) begin
          assert (u_dut.state_r[u_dut.answer_entry_r] == 3'd5);
          assert (walk_ans.result == u_dut.u_results.g_flops.mem_r[u_dut.answer_entry_r][0+:$bits(walk_result_t)]);
          if (answer_young) begin
            assert (answer_distance == EPOCH_W'(walk_ans.age));
            if (watched_r && old_r[u_dut.answer_entry_r]) assert (answer_distance > since_r);
          end
        end
      end
    end
  end

  // COVER
  always @(posedge i_clk) begin
    if (rst_n) begin
      c_old_offered : cover (walk_ans_valid && answer_old && answer_young);
      c_old_after : cover (watched_r && walk_ans_valid && answer_old);
      c_new_after : cover (watched_r && take && walk_ans.result.xlate.ppn == NEW_FRAME && answer_young);
    end
  end

`ifndef SYNTHESIS
  p_answer_recent :
  assert property (@(posedge i_clk) disable iff (!rst_n) walk_ans_valid && answer_young |-> answer_distance <= 2);
  p_old_is_older :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    walk_ans_valid && answer_young && watched_r && answer_old |-> answer_distance > since_r);
`endif

endmodule
