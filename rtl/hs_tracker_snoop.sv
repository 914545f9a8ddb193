// Broadcast snoop of the walk answers held in the miss tracker.
module hs_tracker_snoop
  import hs_pkg::EPOCH_W, hs_pkg::FAULT_NONE, hs_pkg::level_e, hs_pkg::entry_tag_t;
  import hs_pkg::inv_t, hs_pkg::walk_done_t;
#(
    parameter int unsigned ENTRIES = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // BROADCASTS
    input logic i_inv_valid,
    input inv_t i_inv,

    // ENTRIES
    input entry_tag_t [ENTRIES-1:0] i_tag,  // stable while an answer is held
    input logic [ENTRIES-1:0] i_held,  // answer done, on offer or taken
    input logic [ENTRIES-1:0] i_walk_done,  // one-hot, walk-done this cycle
    input walk_done_t i_done,
    input logic [ENTRIES-1:0] i_follow,  // entries whose epoch may move now
    output logic [ENTRIES-1:0] o_covered,  // broadcast applied, covers the answer
    output logic [ENTRIES-1:0] o_passed,  // broadcast applied, misses the answer
    output logic [ENTRIES-1:0][EPOCH_W-1:0] o_epoch,
    output logic [ENTRIES-1:0][EPOCH_W-1:0] o_epoch_held  // next epoch of a held answer
);

  // COMPARE FIELDS
  // The answers stay in the result RAM, so the few fields that the coverage
  // rules read are kept here, written with the walk-done.
  level_e [ENTRIES-1:0] level_r;
  level_e [ENTRIES-1:0] guest_level_r;
  level_e [ENTRIES-1:0] fault_level_r;
  logic   [ENTRIES-1:0] global_r;
  logic   [ENTRIES-1:0] fault_r;
  logic   [ENTRIES-1:0] fault_s1_leaf_r;

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (i_walk_done[entry]) begin
        level_r[entry]         <= i_done.result.xlate.level;
        guest_level_r[entry]   <= i_done.result.xlate.guest_level;
        fault_level_r[entry]   <= i_done.result.fault_level;
        global_r[entry]        <= i_done.result.xlate.is_global;
        fault_r[entry]         <= i_done.result.fault != FAULT_NONE;
        fault_s1_leaf_r[entry] <= i_done.result.fault_s1_leaf;
      end
    end
  end

  logic unused_done_entry;
  assign unused_done_entry = ^i_done.entry;

  // BROADCAST REGISTER
  logic               inv_valid_r;
  inv_t               inv_r;
  logic [EPOCH_W-1:0] apply_epoch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inv_valid_r <= 1'b0;
    end else begin
      inv_valid_r <= i_inv_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_inv_valid) begin
      inv_r <= i_inv;
    end
    if (inv_valid_r) begin
      apply_epoch_r <= inv_r.epoch;
    end
  end

  // COVERAGE COMPARE
  // Same rules as the bank's fill check. A fault is compared at the region
  // of the PTE where its walk stopped.
  logic [ENTRIES-1:0] covered;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_compare
    hs_fence_cover u_fence_match (
        .i_fence        (inv_r.fence),
        .i_vpn          (i_tag[entry].vpn),
        .i_v            (i_tag[entry].v),
        .i_asid         (i_tag[entry].asid),
        .i_vmid         (i_tag[entry].vmid),
        .i_level        (level_r[entry]),
        .i_guest_level  (guest_level_r[entry]),
        .i_global       (global_r[entry]),
        .i_fault        (fault_r[entry]),
        .i_fault_level  (fault_level_r[entry]),
        .i_fault_s1_leaf(fault_s1_leaf_r[entry]),
        .o_covered      (covered[entry])
    );
  end

  // The tag's Bare marker takes no part in coverage.
  logic unused_vs_bare;
  always_comb begin
    unused_vs_bare = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      unused_vs_bare = unused_vs_bare ^ i_tag[entry].vs_bare;
    end
  end

  // RESULT REGISTER
  // The compare is registered, so a broadcast reaches the entries two cycles
  // after it arrives. Until then the entry's age still counts it.
  logic [ENTRIES-1:0] hit_r;
  logic [ENTRIES-1:0] covered_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r <= '0;
    end else begin
      hit_r <= {ENTRIES{inv_valid_r}} & i_held;
    end
  end

  always_ff @(posedge i_clk) begin
    covered_r <= covered;
  end

  assign o_covered = hit_r & covered_r;
  assign o_passed  = hit_r & ~covered_r;

  // ENTRY EPOCHS
  logic [ENTRIES-1:0][EPOCH_W-1:0] epoch_r;
  logic [ENTRIES-1:0][EPOCH_W-1:0] epoch_nxt;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      o_epoch_held[entry] = (o_passed[entry] && i_follow[entry]) ? apply_epoch_r : epoch_r[entry];
      epoch_nxt[entry]    = i_walk_done[entry] ? i_done.epoch : o_epoch_held[entry];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r <= '0;
    end else begin
      epoch_r <= epoch_nxt;
    end
  end

  assign o_epoch = epoch_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_apply_follows_broadcast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|hit_r) |-> $past(inv_valid_r));
  a_apply_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (hit_r & ~$past(i_held)) == '0);
  a_no_done_while_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_walk_done & i_held) == '0);
`endif

endmodule
