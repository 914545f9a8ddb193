// L1 epoch and broadcast history, and the decision to keep a fill of an older epoch.
module hs_l1_history
  import hs_pkg::*;
#(
    parameter int unsigned MSHRS = L1_MSHRS
) (
    input logic i_clk,
    input logic i_rst_n,

    // BROADCAST
    input  logic   i_inv_valid,  // arrival cycle
    input  inv_t   i_inv,
    output fence_t o_last_fence, // latest broadcast, valid after its arrival cycle

    // MSHR KEYS
    input logic [MSHRS-1:0][VPN_W-1:0] i_vpn,
    input ctx_t [MSHRS-1:0]            i_ctx,

    // FILL
    input  logic                 i_fill_valid,
    input  logic   [ MSHR_W-1:0] i_fill_mshr,
    input  logic   [EPOCH_W-1:0] i_fill_epoch,
    input  fault_e               i_fill_fault,
    input  level_e               i_fill_fault_level,
    input  logic                 i_fill_fault_s1_leaf,
    input  level_e               i_fill_level,
    input  level_e               i_fill_guest_level,
    input  logic                 i_fill_global,
    output logic   [  MSHRS-1:0] o_keep               // a fill for this MSHR would be kept
);

  localparam int unsigned HISTORY = L1_HISTORY;
  localparam int unsigned NUM_LEVELS = 4;

  if (HISTORY < 2) begin : g_history_limit
    $error("the history shift needs L1_HISTORY of two or more");
  end

  // HISTORY
  // Entry 0 is the latest broadcast. Epochs step by one per broadcast, so
  // entry h brought the epoch that is h below the current one.
  logic   [EPOCH_W-1:0] epoch_r;
  logic   [HISTORY-1:0] history_valid_r;
  fence_t [HISTORY-1:0] history_fence_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r         <= '0;
      history_valid_r <= '0;
    end else if (i_inv_valid) begin
      epoch_r         <= i_inv.epoch;
      history_valid_r <= {history_valid_r[HISTORY-2:0], 1'b1};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_inv_valid) begin
      history_fence_r <= {history_fence_r[HISTORY-2:0], i_inv.fence};
    end
  end

  assign o_last_fence = history_fence_r[0];

  // BROADCASTS SINCE THE FILL
  // A fill in the arrival cycle is judged by the history before the arriving
  // broadcast, which reaches its entry and its held answers when it is
  // applied in the next cycle.
  logic [EPOCH_W-1:0] age;
  logic               fill_fault;

  assign age        = epoch_r - i_fill_epoch;
  assign fill_fault = i_fill_fault != FAULT_NONE;

  // COVERAGE PER MSHR
  // Every MSHR and history entry is compared at each size from registers, so
  // the fill's size and MSHR number only select among the results. A fault
  // is selected at the size of its stopping PTE. The fault flags reach the
  // compares only beside the global flag, at the last gate of the address
  // and ASID matches.
  logic [MSHRS-1:0][HISTORY-1:0] safe;

  for (genvar mshr = 0; mshr < MSHRS; mshr++) begin : g_mshr
    level_e compare_level;

    assign compare_level = cover_level(i_ctx[mshr].v, i_fill_level, i_fill_guest_level, fill_fault,
                                       i_fill_fault_level);

    for (genvar slot = 0; slot < HISTORY; slot++) begin : g_slot
      logic [NUM_LEVELS-1:0] level_covered;

      for (genvar level = 0; level < NUM_LEVELS; level++) begin : g_level
        hs_fence_cover u_cover (
            .i_fence        (history_fence_r[slot]),
            .i_vpn          (i_vpn[mshr]),
            .i_v            (i_ctx[mshr].v),
            .i_asid         (i_ctx[mshr].asid),
            .i_vmid         (i_ctx[mshr].vmid),
            .i_level        (level_e'(level)),
            .i_guest_level  (level_e'(level)),
            .i_global       (i_fill_global),
            .i_fault        (fill_fault),
            .i_fault_level  (level_e'(level)),
            .i_fault_s1_leaf(i_fill_fault_s1_leaf),
            .o_covered      (level_covered[level])
        );
      end

      assign safe[mshr][slot] = history_valid_r[slot] && !level_covered[compare_level];
    end
  end

  // KEEP DECISION
  always_comb begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      o_keep[mshr] = (32'(age) <= HISTORY);
      for (int slot = 0; slot < HISTORY; slot++) begin
        if ((32'(age) > slot) && !safe[mshr][slot]) begin
          o_keep[mshr] = 1'b0;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_epoch_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_inv_valid |-> (i_inv.epoch == epoch_r + EPOCH_W'(1)));
  logic history_holds;  // every broadcast since the fill's epoch is in the history

  always_comb begin
    history_holds = 1'b1;
    for (int slot = 0; slot < HISTORY; slot++) begin
      if ((32'(age) > slot) && !history_valid_r[slot]) begin
        history_holds = 1'b0;
      end
    end
  end

  a_kept_within_history :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_valid && o_keep[i_fill_mshr] |-> (32'(age) <= HISTORY) && history_holds);
`endif

endmodule
