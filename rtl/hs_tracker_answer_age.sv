// Broadcast snoop, age and epoch of the walk answers that the miss tracker holds.
module hs_tracker_answer_age
  import hs_pkg::EPOCH_W, hs_pkg::ANSWER_AGE_W, hs_pkg::ANSWER_AGE_LIMIT, hs_pkg::entry_tag_t;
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
    input  entry_tag_t [ENTRIES-1:0]                   i_tag,
    input  logic       [ENTRIES-1:0]                   i_done,
    input  logic       [ENTRIES-1:0]                   i_offered,
    input  logic       [ENTRIES-1:0]                   i_filling,    // taken, may be offered again
    input  logic       [ENTRIES-1:0]                   i_done_nxt,   // done in the next cycle
    input  logic       [ENTRIES-1:0]                   i_walk_done,  // one-hot
    input  walk_done_t                                 i_walk_data,
    output logic       [ENTRIES-1:0][ANSWER_AGE_W-1:0] o_age,
    output logic       [ENTRIES-1:0][     EPOCH_W-1:0] o_epoch,
    output logic       [ENTRIES-1:0]                   o_at_limit,
    output logic       [ENTRIES-1:0]                   o_offerable,  // done and under the limit
    output logic       [ENTRIES-1:0]                   o_expired,    // done at the limit
    output logic       [ENTRIES-1:0]                   o_cover,      // covered now and held

    // ANSWER
    input  logic [     ENTRIES-1:0] i_pick,
    input  logic                    i_fetch,
    input  logic [     ENTRIES-1:0] i_answer,       // the offered entry, one-hot
    output logic                    o_pick_over,    // the pick would be offered at the limit
    output logic [ANSWER_AGE_W-1:0] o_answer_age,
    output logic [     EPOCH_W-1:0] o_answer_epoch
);

  localparam logic [ANSWER_AGE_W-1:0] AGE_MAX = '1;
  localparam logic [ANSWER_AGE_W-1:0] AGE_LIMIT = ANSWER_AGE_W'(ANSWER_AGE_LIMIT);

  function automatic logic [ANSWER_AGE_W-1:0] age_step(logic [ANSWER_AGE_W-1:0] age,
                                                       logic broadcast);
    return (broadcast && age != AGE_MAX) ? age + ANSWER_AGE_W'(1) : age;
  endfunction

  logic [ENTRIES-1:0][ANSWER_AGE_W-1:0] age_r;
  logic [ENTRIES-1:0][ANSWER_AGE_W-1:0] age_nxt;
  logic [ENTRIES-1:0][ANSWER_AGE_W-1:0] held_age;
  logic [ENTRIES-1:0] at_limit_r;
  logic [ENTRIES-1:0] near_limit_r;  // would reach the limit with one more broadcast
  logic [ENTRIES-1:0] offerable_r;

  // SNOOP
  // Every broadcast is compared with the answers that are done, on offer or
  // taken and waiting for their fill report, and all follow it alike. A taken
  // answer is followed because late waiters may get it offered again. One that misses an answer moves its epoch
  // forward and takes back the count it added to the age. One that covers an
  // answer sends the age to the maximum, so a done entry is walked again and
  // an offered one is dropped by the bank.
  logic [ENTRIES-1:0] held;
  logic [ENTRIES-1:0] following;  // held and under the limit
  logic [ENTRIES-1:0] covered;
  logic [ENTRIES-1:0] passed;
  logic [ENTRIES-1:0] covering;
  logic [ENTRIES-1:0] passing;
  logic [ENTRIES-1:0][EPOCH_W-1:0] epoch_held;

  assign held      = i_done | i_offered | i_filling;
  assign following = held & ~at_limit_r;

  hs_tracker_snoop #(
      .ENTRIES(ENTRIES)
  ) u_snoop (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_inv_valid (i_inv_valid),
      .i_inv       (i_inv),
      .i_tag       (i_tag),
      .i_held      (held),
      .i_walk_done (i_walk_done),
      .i_done      (i_walk_data),
      .i_follow    (following),
      .o_covered   (covered),
      .o_passed    (passed),
      .o_epoch     (o_epoch),
      .o_epoch_held(epoch_held)
  );

  assign covering = covered & held;
  assign passing  = passed & following;

  // AGE
  // Every entry counts the broadcasts from the cycle its walk-done arrives,
  // that cycle included because the walk's epoch may predate it. A pass and a
  // broadcast in one cycle leave the count as it is. The walk-done select
  // comes last because it is the late input, and an entry that finishes its
  // walk is never held.
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      held_age[entry] = age_step(age_r[entry], i_inv_valid);
      if (covering[entry]) begin
        held_age[entry] = AGE_MAX;
      end else if (passing[entry]) begin
        held_age[entry] = i_inv_valid ? age_r[entry] : age_r[entry] - ANSWER_AGE_W'(1);
      end
      age_nxt[entry] = i_walk_done[entry] ? ANSWER_AGE_W'(i_inv_valid) : held_age[entry];
    end
  end

  // The limit compares are registered with the counts, and so are the
  // requests of the answer arbiter, which keeps the state decode off it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r        <= '0;
      at_limit_r   <= '0;
      near_limit_r <= '0;
      offerable_r  <= '0;
    end else begin
      age_r <= age_nxt;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        at_limit_r[entry]   <= age_nxt[entry] >= AGE_LIMIT;
        near_limit_r[entry] <= age_step(age_nxt[entry], 1'b1) >= AGE_LIMIT;
        offerable_r[entry]  <= i_done_nxt[entry] && age_nxt[entry] < AGE_LIMIT;
      end
    end
  end

  assign o_age = age_r;
  assign o_at_limit = at_limit_r;
  assign o_offerable = offerable_r;
  assign o_expired = i_done & at_limit_r;
  assign o_cover = covering;

  // OFFER CHECK
  // A pick whose count would reach the limit at the offer is not offered, so
  // it is walked again a cycle later. Both outcomes come from registers and
  // the broadcast only selects. A pass that lowers the count now is ignored,
  // which at worst holds the pick back a cycle.
  assign o_pick_over = (i_inv_valid ? |(i_pick & near_limit_r) : |(i_pick & at_limit_r)) ||
      |(i_pick & covering);

  // ANSWER AGE AND EPOCH
  // The offered answer keeps its own copy of the count and epoch of its
  // entry, which keeps the entry mux off the answer port.
  logic [ANSWER_AGE_W-1:0] pick_age;
  logic [ANSWER_AGE_W-1:0] answer_age;
  logic [     EPOCH_W-1:0] pick_epoch;
  logic [     EPOCH_W-1:0] answer_epoch;

  always_comb begin
    pick_age     = '0;
    answer_age   = '0;
    pick_epoch   = '0;
    answer_epoch = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (i_pick[entry]) begin
        pick_age   = pick_age | held_age[entry];
        pick_epoch = pick_epoch | epoch_held[entry];
      end
      if (i_answer[entry]) begin
        answer_age   = answer_age | held_age[entry];
        answer_epoch = answer_epoch | epoch_held[entry];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_answer_age   <= i_fetch ? pick_age : answer_age;
    o_answer_epoch <= i_fetch ? pick_epoch : answer_epoch;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The checker follows the broadcast epochs, which step by one. An answer
  // held under the limit is behind them by exactly its age, and that age
  // never exceeds the two cycles of the snoop.
  logic [EPOCH_W-1:0] seen_epoch_r;
  logic [ENTRIES-1:0] covered_since_r;  // a covering broadcast was applied since the walk-done

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_epoch_r <= '0;
    end else if (i_inv_valid) begin
      seen_epoch_r <= i_inv.epoch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      covered_since_r <= '0;
    end else begin
      covered_since_r <= (covered_since_r | covering) & ~i_walk_done;
    end
  end

  a_age_limit_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) offerable_r == (i_done & ~at_limit_r));
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_age_checks
    a_age_start :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_walk_done[entry] |=> age_r[entry] == ANSWER_AGE_W'($past(
        i_inv_valid
    )));
    a_age_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && !i_walk_done[entry] && !covering[entry] && !passing[entry] |=>
      age_r[entry] == age_step(
        $past(age_r[entry]), $past(i_inv_valid)
    ));
    a_age_pass :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && passing[entry] |-> age_r[entry] != '0 ##1
      age_r[entry] == $past(
        age_r[entry]
    ) + ANSWER_AGE_W'($past(
        i_inv_valid
    )) - ANSWER_AGE_W'(1));
    a_age_cover :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && covering[entry] |=> age_r[entry] == AGE_MAX);
    a_covered_walks_again :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && covering[entry] && i_done[entry] && !o_expired[entry] |=> o_expired[entry]);
    a_held_epoch :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held[entry] && !at_limit_r[entry] |->
      age_r[entry] <= ANSWER_AGE_W'(2) && (seen_epoch_r - o_epoch[entry]) == EPOCH_W'(age_r[entry]));
    // Only a covering broadcast brings a held answer to the limit.
    a_limit_covered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held[entry] && at_limit_r[entry] |-> covered_since_r[entry]);
  end
`endif

endmodule
