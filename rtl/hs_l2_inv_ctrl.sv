// Invalidation control of one L2 bank: epoch, cleanup, set reads, acknowledge and fill history.
module hs_l2_inv_ctrl
  import hs_pkg::EPOCH_W, hs_pkg::PAGE_OFFSET_W, hs_pkg::inv_t, hs_pkg::fence_t;
  import hs_pkg::VPN_W, hs_pkg::ASID_W, hs_pkg::VMID_W, hs_pkg::level_e, hs_pkg::LEVEL_4K;
  import hs_pkg::ANSWER_AGE_W, hs_pkg::ANSWER_AGE_LIMIT;
  import hs_pkg::FENCE_SFENCE_VMA, hs_pkg::FENCE_HFENCE_VVMA, hs_pkg::FENCE_HFENCE_GVMA;
#(
  parameter  int unsigned NUM_BANKS  = hs_pkg::NUM_BANKS,
  parameter  int unsigned BANK_INDEX = 0,
  parameter  int unsigned SETS       = hs_pkg::L2_SETS,
  parameter  int unsigned HISTORY    = 4,
  localparam int unsigned BANK_W     = $clog2(NUM_BANKS),
  localparam int unsigned SET_W      = $clog2(SETS)
) (
  input logic i_clk,
  input logic i_rst_n,

  // BROADCAST
  input  logic i_inv_valid,
  input  inv_t i_inv,
  output logic o_inv_ack,

  // EPOCH
  output logic [EPOCH_W-1:0] o_epoch,     // adopted at the end of a broadcast cycle
  output logic [EPOCH_W-1:0] o_epoch_now, // including a broadcast in this cycle

  // CLEANUP
  output logic   o_active,           // hits and fills are checked against o_fence
  output logic   o_active_next,
  output fence_t o_fence,
  output logic   o_clear_v0,
  output logic   o_clear_v1,
  output logic   o_clear_splintered,

  // SET READS
  input  logic [ SETS-1:0] i_set_held,    // sets with a valid way in the next cycle
  input  logic             i_write_next,  // a fill write owns the next slot
  output logic             o_read_plan,   // a set read takes the slot after next
  output logic             o_read,        // a set read owns this slot
  output logic [SET_W-1:0] o_read_set,
  output logic             o_compare,     // tags of the last set read are compared
  output logic [SET_W-1:0] o_compare_set,

  // FILL CHECK
  // The fill at the bank input is compared with every fence of the history
  // and with the broadcast of this cycle. The result is taken in the compare
  // stage, where only the broadcast of that cycle is compared.
  input  logic   [     EPOCH_W-1:0] i_fill_epoch,
  input  logic   [ANSWER_AGE_W-1:0] i_fill_age,
  input  logic   [       VPN_W-1:0] i_fill_vpn,
  input  logic                      i_fill_v,
  input  logic   [      ASID_W-1:0] i_fill_asid,
  input  logic   [      VMID_W-1:0] i_fill_vmid,
  input  level_e                    i_fill_level,
  input  level_e                    i_fill_guest_level,
  input  logic                      i_fill_global,
  input  logic                      i_fill_fault,
  input  level_e                    i_fill_fault_level,
  input  logic                      i_fill_fault_s1_leaf,
  input  logic   [       VPN_W-1:0] i_check_vpn,          // fill in the compare stage
  input  logic                      i_check_v,
  input  logic   [      ASID_W-1:0] i_check_asid,
  input  logic   [      VMID_W-1:0] i_check_vmid,
  input  level_e                    i_check_level,
  input  level_e                    i_check_guest_level,
  input  logic                      i_check_global,
  input  logic                      i_check_fault,
  input  level_e                    i_check_fault_level,
  input  logic                      i_check_fault_s1_leaf,
  output logic                      o_fill_keep,          // no broadcast since its epoch covers it
  output logic                      o_fill_keep_stored,   // same, without this cycle's broadcast
  output logic                      o_fill_covered        // covered by the cleanup fence
);

  typedef enum logic [2:0] {
    CLEANUP_CLEAR_V0 = 3'd0,  // every V=0 entry, through the V copies
    CLEANUP_CLEAR_V1 = 3'd1,  // every V=1 entry, through the V copies
    CLEANUP_ADDRESS  = 3'd2,  // one set read, splintered entries for V=1
    CLEANUP_SWEEP    = 3'd3,  // every held set, one read every other cycle
    CLEANUP_REMOTE   = 3'd4   // address of another bank, superpages and splintered entries
  } cleanup_e;

  logic [EPOCH_W-1:0] epoch_r;
  logic [EPOCH_W-1:0] epoch_nxt;
  fence_t fence_r;
  fence_t fence_nxt;
  cleanup_e cleanup_r;
  cleanup_e cleanup_nxt;
  cleanup_e cleanup_start;
  logic active_r;
  logic active_nxt;
  logic read_plan_r;
  logic read_plan_nxt;
  logic read_r;
  logic read_nxt;
  logic [SET_W-1:0] read_set_r;
  logic [SET_W-1:0] read_set_nxt;
  logic [SETS-1:0] sweep_sets_r;  // held sets not yet read or planned
  logic [SETS-1:0] sweep_sets_nxt;
  logic sweep_begin_r;  // first cycle of a sweep
  logic sweep_begin_nxt;
  logic [SETS-1:0] search_first;
  logic [SET_W-1:0] search_set;
  logic search_any;
  logic sweep_step;
  logic sweep_idle;
  logic compare_r;
  logic compare_nxt;
  logic compare_last_r;
  logic compare_last_nxt;
  logic [SET_W-1:0] compare_set_r;
  logic [SET_W-1:0] compare_set_nxt;
  logic ack_r;
  logic ack_nxt;
  logic start;
  logic start_read;
  logic home;
  logic read_last;
  logic finish;
  logic [SET_W-1:0] address_set;
  logic [HISTORY-1:0] history_valid_r;
  logic [HISTORY-1:0] history_valid_nxt;
  fence_t history_fence_r[1:HISTORY-1];
  logic [HISTORY:0] history_covered;
  logic [HISTORY-1:0] next_covered;
  logic [HISTORY-1:0] history_needed;
  logic history_complete;
  logic [EPOCH_W-1:0] fill_age;
  logic fill_young;
  logic [HISTORY:0] history_covered_r;
  logic history_shift_r;  // the history moved on after the compare
  logic [HISTORY-1:0] history_needed_r;
  logic history_complete_r;
  logic fill_fresh_r;  // of the epoch of the check cycle
  logic fill_young_r;
  logic check_covered;

  // DECODE
  assign start       = i_rst_n && i_inv_valid;
  assign address_set = i_inv.fence.addr[PAGE_OFFSET_W+BANK_W+:SET_W];
  assign home        = i_inv.fence.addr[PAGE_OFFSET_W+:BANK_W] == BANK_W'(BANK_INDEX);

  always_comb begin
    cleanup_start = CLEANUP_SWEEP;
    if (i_inv.fence.has_addr && ((i_inv.fence.kind == FENCE_SFENCE_VMA)
        || (i_inv.fence.kind == FENCE_HFENCE_VVMA))) begin
      cleanup_start = home ? CLEANUP_ADDRESS : CLEANUP_REMOTE;
    end else if ((i_inv.fence.kind == FENCE_SFENCE_VMA) && !i_inv.fence.has_addr
        && !i_inv.fence.has_asid) begin
      cleanup_start = CLEANUP_CLEAR_V0;
    end else if (((i_inv.fence.kind == FENCE_HFENCE_GVMA) && !i_inv.fence.has_vmid)
        || ((i_inv.fence.kind == FENCE_HFENCE_VVMA) && !i_inv.fence.has_addr
        && !i_inv.fence.has_asid && !i_inv.fence.has_vmid)) begin
      cleanup_start = CLEANUP_CLEAR_V1;
    end
  end

  // SWEEP SEARCH
  // A sweep reads only the sets that hold a valid way at its broadcast, in
  // ascending order. The held sets are registered in the broadcast cycle,
  // and the lowest one left is searched from that register in the next
  // cycle and at every read, so the search starts at a flop. Fills during
  // the sweep add no set, because the bank writes no fill that the fence
  // covers while its cleanup runs.
  hs_first_one #(
    .WIDTH(SETS)
  ) u_sweep_first (
    .i_bits (sweep_sets_r),
    .o_first(search_first),
    .o_any  (search_any)
  );

  hs_onehot_index #(
    .WIDTH(SETS)
  ) u_sweep_index (
    .i_one_hot(search_first),
    .o_index  (search_set)
  );

  assign sweep_begin_nxt = start && (cleanup_start == CLEANUP_SWEEP);
  assign sweep_step = sweep_begin_r || (read_r && (cleanup_r == CLEANUP_SWEEP));

  always_comb begin
    sweep_sets_nxt = sweep_sets_r;
    if (sweep_step) begin
      sweep_sets_nxt = sweep_sets_r & ~search_first;
    end
    if (start) begin
      sweep_sets_nxt = (cleanup_start == CLEANUP_SWEEP) ? i_set_held : '0;
    end
  end

  assign start_read = start && (cleanup_start == CLEANUP_ADDRESS);

  // SET READ SEQUENCE
  // A read is planned two cycles ahead, because the bank offers its slots
  // from a register. A sweep never reads in two cycles running, so that
  // lookups and fills keep every other slot. A fill taken in the slot before
  // a planned read writes in that slot, and the read moves to the next one.
  assign read_nxt = read_plan_r && !i_write_next;
  assign read_last = (cleanup_r == CLEANUP_ADDRESS) || !search_any;
  assign read_plan_nxt = start_read || (sweep_begin_r && search_any) || (read_r && !read_last)
      || (read_plan_r && i_write_next);

  always_comb begin
    read_set_nxt     = read_set_r;
    compare_nxt      = 1'b0;
    compare_set_nxt  = read_set_r;
    compare_last_nxt = read_last;
    if (read_r) begin
      compare_nxt = 1'b1;
    end
    if (sweep_step) begin
      read_set_nxt = search_set;
    end
    if (start_read) begin
      read_set_nxt = address_set;
    end
  end

  // CLEANUP STATE
  // A sweep that found no held set ends in its first cycle, like a clear.
  assign sweep_idle = sweep_begin_r && !search_any;
  assign finish = (active_r && ((cleanup_r == CLEANUP_CLEAR_V0) || (cleanup_r == CLEANUP_CLEAR_V1)
      || (cleanup_r == CLEANUP_REMOTE))) || sweep_idle || (compare_r && compare_last_r);

  always_comb begin
    epoch_nxt   = epoch_r;
    fence_nxt   = fence_r;
    cleanup_nxt = cleanup_r;
    active_nxt  = active_r && !finish;
    ack_nxt     = finish;
    if (start) begin
      epoch_nxt   = i_inv.epoch;
      fence_nxt   = i_inv.fence;
      cleanup_nxt = cleanup_start;
      active_nxt  = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r        <= '0;
      cleanup_r      <= CLEANUP_SWEEP;
      active_r       <= 1'b0;
      read_plan_r    <= 1'b0;
      read_r         <= 1'b0;
      read_set_r     <= '0;
      sweep_sets_r   <= '0;
      sweep_begin_r  <= 1'b0;
      compare_r      <= 1'b0;
      compare_last_r <= 1'b0;
      compare_set_r  <= '0;
      ack_r          <= 1'b0;
    end else begin
      epoch_r        <= epoch_nxt;
      cleanup_r      <= cleanup_nxt;
      active_r       <= active_nxt;
      read_plan_r    <= read_plan_nxt;
      read_r         <= read_nxt;
      read_set_r     <= read_set_nxt;
      sweep_sets_r   <= sweep_sets_nxt;
      sweep_begin_r  <= sweep_begin_nxt;
      compare_r      <= compare_nxt;
      compare_last_r <= compare_last_nxt;
      compare_set_r  <= compare_set_nxt;
      ack_r          <= ack_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    fence_r <= fence_nxt;
  end

  // FILL HISTORY
  // The last HISTORY broadcasts, newest first. Broadcasts step the epoch by
  // one, so slot k holds the broadcast of epoch o_epoch - k. Slot 0 is the
  // fence register of the cleanup. A fill whose age is under the limit is at
  // most HISTORY broadcasts old when it is checked.
  assign history_valid_nxt = start ? {history_valid_r[HISTORY-2:0], 1'b1} : history_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_valid_r <= '0;
    end else begin
      history_valid_r <= history_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      history_fence_r[1] <= fence_r;
      for (int slot = 2; slot < HISTORY; slot++) begin
        history_fence_r[slot] <= history_fence_r[slot-1];
      end
    end
  end

  // FILL COMPARE AT THE INPUT
  // Slot HISTORY is the broadcast of this cycle, which becomes slot 0 of the
  // check cycle.
  for (genvar slot = 0; slot <= HISTORY; slot++) begin : g_history_match
    fence_t slot_fence;

    if (slot == HISTORY) begin : g_incoming
      assign slot_fence = i_inv.fence;
    end else if (slot == 0) begin : g_newest
      assign slot_fence = fence_r;
    end else begin : g_stored
      assign slot_fence = history_fence_r[slot];
    end

    hs_fence_cover u_fence_match (
      .i_fence        (slot_fence),
      .i_vpn          (i_fill_vpn),
      .i_v            (i_fill_v),
      .i_asid         (i_fill_asid),
      .i_vmid         (i_fill_vmid),
      .i_level        (i_fill_level),
      .i_guest_level  (i_fill_guest_level),
      .i_global       (i_fill_global),
      .i_fault        (i_fill_fault),
      .i_fault_level  (i_fill_fault_level),
      .i_fault_s1_leaf(i_fill_fault_s1_leaf),
      .o_covered      (history_covered[slot])
    );
  end

  // A fill of the current epoch needs no history. An older one needs every
  // broadcast after its epoch, counted at the epoch of the check cycle.
  assign fill_age   = epoch_nxt - i_fill_epoch;
  assign fill_young = i_fill_age < ANSWER_AGE_W'(ANSWER_AGE_LIMIT);

  always_comb begin
    for (int slot = 0; slot < HISTORY; slot++) begin
      history_needed[slot] = EPOCH_W'(slot) < fill_age;
    end
  end

  assign history_complete = (int'(fill_age) <= HISTORY)
      && ((history_needed & ~history_valid_nxt) == '0);

  always_ff @(posedge i_clk) begin
    history_covered_r  <= history_covered;
    history_shift_r    <= start;
    history_needed_r   <= history_needed;
    history_complete_r <= history_complete;
    fill_fresh_r       <= fill_age == '0;
    fill_young_r       <= fill_young;
  end

  // FILL CHECK IN THE COMPARE STAGE
  // A broadcast in this cycle is newer than every fill.
  always_comb begin
    for (int slot = 0; slot < HISTORY; slot++) begin
      if (!history_shift_r) begin
        next_covered[slot] = history_covered_r[slot];
      end else if (slot == 0) begin
        next_covered[slot] = history_covered_r[HISTORY];
      end else begin
        next_covered[slot] = history_covered_r[slot-1];
      end
    end
  end

  hs_fence_cover u_check_match (
    .i_fence        (i_inv.fence),
    .i_vpn          (i_check_vpn),
    .i_v            (i_check_v),
    .i_asid         (i_check_asid),
    .i_vmid         (i_check_vmid),
    .i_level        (i_check_level),
    .i_guest_level  (i_check_guest_level),
    .i_global       (i_check_global),
    .i_fault        (i_check_fault),
    .i_fault_level  (i_check_fault_level),
    .i_fault_s1_leaf(i_check_fault_s1_leaf),
    .o_covered      (check_covered)
  );

  assign o_fill_keep_stored = fill_young_r && (fill_fresh_r || (history_complete_r
      && ((history_needed_r & next_covered) == '0)));
  assign o_fill_keep = o_fill_keep_stored && !(start && check_covered);
  assign o_fill_covered = next_covered[0];

  // OUTPUTS
  assign o_inv_ack = i_rst_n && ack_r;
  assign o_epoch = epoch_r;
  assign o_epoch_now = start ? i_inv.epoch : epoch_r;
  assign o_active = active_r;
  assign o_active_next = active_nxt;
  assign o_fence = fence_r;
  assign o_clear_v0 = active_r && (cleanup_r == CLEANUP_CLEAR_V0);
  assign o_clear_v1 = active_r && (cleanup_r == CLEANUP_CLEAR_V1);
  assign o_clear_splintered = active_r && (fence_r.kind == FENCE_HFENCE_VVMA) && fence_r.has_addr;
  assign o_read_plan = read_plan_nxt;
  assign o_read = read_r;
  assign o_read_set = read_set_r;
  assign o_compare = compare_r;
  assign o_compare_set = compare_set_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert ((HISTORY >= 2) && (HISTORY < (1 << EPOCH_W) - 1))
    else $fatal(1, "hs_l2_inv_ctrl: HISTORY must lie between 2 and the epoch range");
    assert ((NUM_BANKS >= 2) && (BANK_INDEX < NUM_BANKS))
    else $fatal(1, "hs_l2_inv_ctrl: BANK_INDEX must name one of at least two banks");
  end

  a_epoch_steps_by_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_inv_valid |-> (i_inv.epoch == epoch_r + 1'b1))
  else $error("hs_l2_inv_ctrl: broadcast epoch is not the next one");

  a_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_inv_valid |-> !active_r)
  else $error("hs_l2_inv_ctrl: broadcast before the previous one was acknowledged");

  a_ack_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ack_r |-> !active_r && !read_plan_r && !read_r && !compare_r)
  else $error("hs_l2_inv_ctrl: acknowledge with cleanup still running");

  a_ack_follows_cleanup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_nxt |-> active_r)
  else $error("hs_l2_inv_ctrl: acknowledge without a broadcast");

  a_read_when_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_r |-> active_r)
  else $error("hs_l2_inv_ctrl: set read outside a cleanup");

  a_read_planned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_r |-> $past(read_plan_r))
  else $error("hs_l2_inv_ctrl: set read without its planned slot");

  a_read_not_twice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_r |=> !read_r)
  else $error("hs_l2_inv_ctrl: set reads in two cycles running");

  // A fill moves a planned read at most once, because the slot after the
  // fill is its write slot, which the plan has already closed. Reads then
  // close at most two slots in a row.
  a_read_moved_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_plan_r && i_write_next |=> !i_write_next)
  else $error("hs_l2_inv_ctrl: planned set read moved twice");

  a_read_closes_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_plan_r && $past(read_plan_r) |-> !read_plan_nxt)
  else $error("hs_l2_inv_ctrl: set reads closed three slots in a row");

  a_sweep_ascending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_r && (cleanup_r == CLEANUP_SWEEP) && !read_last |=> (read_set_r > $past(read_set_r)))
  else $error("hs_l2_inv_ctrl: sweep reads out of order");

  a_sweep_done_at_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_r |-> (sweep_sets_r == '0))
  else $error("hs_l2_inv_ctrl: acknowledge with held sets left to sweep");

  // Every set held at the broadcast of a sweep is read before the acknowledge.
  logic [SETS-1:0] unread_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unread_r <= '0;
    end else if (start) begin
      unread_r <= (cleanup_start == CLEANUP_SWEEP) ? i_set_held : '0;
    end else if (read_r) begin
      unread_r[read_set_r] <= 1'b0;
    end
  end

  a_sweep_reads_every_held_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_r |-> (unread_r == '0))
  else $error("hs_l2_inv_ctrl: acknowledge before every held set was read");

  a_sweep_reads_only_held_sets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_r && (cleanup_r == CLEANUP_SWEEP) |-> unread_r[read_set_r])
  else $error("hs_l2_inv_ctrl: sweep read of a set not held at the broadcast, or read twice");

  a_fence_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_inv_valid |-> (i_inv.fence.kind inside {FENCE_SFENCE_VMA, FENCE_HFENCE_VVMA, FENCE_HFENCE_GVMA}))
  else $error("hs_l2_inv_ctrl: unknown fence kind");
`endif

endmodule
