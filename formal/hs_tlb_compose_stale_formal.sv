// Stale-answer invariant of the small block, composed from the unit contracts.
module hs_tlb_compose_stale_formal
  import hs_pkg::EPOCH_W, hs_pkg::ANSWER_AGE_W, hs_pkg::ANSWER_AGE_LIMIT;
#(
    parameter int unsigned NUM_L1S   = 2,  // data ports of the two cores
    parameter int unsigned NUM_BANKS = 2
) (
    input logic i_clk,

    // free inputs
    input logic                          i_write,         // the page's leaf changes
    input logic                          i_fence_valid,   // core 0's fence
    input logic                          i_inv_valid,
    input logic                          i_inv_core,      // the broadcast carries core 0's fence
    input logic [NUM_L1S-1:0]            i_l1_ack,
    input logic [NUM_BANKS-1:0]          i_bank_ack,
    input logic                          i_walker_ack,
    input logic                          i_done,
    input logic                          i_walk_done,
    input logic                          i_walk_done_old,
    input logic [EPOCH_W-1:0]            i_walk_done_epoch,
    input logic                          i_offer_valid,
    input logic                          i_offer_old,
    input logic [EPOCH_W-1:0]            i_offer_epoch,
    input logic [ANSWER_AGE_W-1:0]       i_offer_age,
    input logic                          i_take,
    input logic                          i_rsp_valid,
    input logic                          i_rsp_old,
    input logic [EPOCH_W-1:0]            i_rsp_epoch,
    input logic                          i_accept,        // a lookup for the page at L1 0
    input logic                          i_answer,
    input logic                          i_answer_old
);

  localparam int unsigned NUM_AGENTS = NUM_L1S + NUM_BANKS + 1;
  localparam logic [EPOCH_W-1:0] SINCE_MAX = EPOCH_W'(4);

  // RESET
  logic start_r = 1'b1;
  logic rst_n;

  always @(posedge i_clk) begin
    start_r <= 1'b0;
  end

  assign rst_n = !start_r;

  // MEMORY AND FENCE
  // The leaf changes once. Core 0 raises its fence after the change and holds
  // it until done.
  logic written_r;
  logic fence_r;

  always @(posedge i_clk) begin
    if (!rst_n) begin
      written_r <= 1'b0;
      fence_r   <= 1'b0;
    end else begin
      if (i_write) written_r <= 1'b1;
      fence_r <= i_fence_valid && !i_done;
    end
  end

  always_comb begin
    if (!rst_n || written_r) assume (!i_write);
    if (!written_r) assume (!i_fence_valid);
    if (fence_r) assume (i_fence_valid);
    if (!i_fence_valid) assume (!i_done);
  end

  // ENGINE
  // One broadcast outstanding, every agent acknowledges it once at least a
  // cycle later, and epochs step by one (engine and shootdown proofs). The
  // broadcast of core 0's fence is the watched one, B.
  logic [NUM_AGENTS-1:0] owed_r;
  logic [NUM_AGENTS-1:0] ack;
  logic [EPOCH_W-1:0]    epoch_r;
  logic                  watch_now;
  logic                  watched_r;  // B has arrived, from the cycle after it
  logic [EPOCH_W-1:0]    since_r;    // broadcasts after B, saturating
  logic                  owed_b_r;   // acknowledges of B still owed
  logic                  b_done_r;   // every agent has acknowledged B
  logic [NUM_L1S-1:0]    l1_acked_r;  // the L1 has acknowledged B

  assign ack       = {i_walker_ack, i_bank_ack, i_l1_ack};
  assign watch_now = i_inv_valid && i_inv_core && !watched_r;

  always @(posedge i_clk) begin
    if (!rst_n) begin
      owed_r     <= '0;
      epoch_r    <= '0;
      watched_r  <= 1'b0;
      since_r    <= '0;
      owed_b_r   <= 1'b0;
      b_done_r   <= 1'b0;
      l1_acked_r <= '0;
    end else begin
      owed_r <= i_inv_valid ? '1 : owed_r & ~ack;
      if (i_inv_valid) epoch_r <= epoch_r + 1'b1;
      if (watch_now) watched_r <= 1'b1;
      if (watched_r && i_inv_valid && since_r != SINCE_MAX) since_r <= since_r + 1'b1;
      if (watch_now) owed_b_r <= 1'b1;
      else if (owed_b_r && (owed_r & ~ack) == '0) owed_b_r <= 1'b0;
      if (owed_b_r && (owed_r & ~ack) == '0) b_done_r <= 1'b1;
      if (watched_r && since_r == '0) l1_acked_r <= l1_acked_r | (i_l1_ack & owed_r[NUM_L1S-1:0]);
    end
  end

  always_comb begin
    if (!rst_n || owed_r != '0) assume (!i_inv_valid);
    assume ((ack & ~owed_r) == '0);
    if (i_inv_valid) assume (ack == '0);
    if (i_inv_core) assume (i_fence_valid);
    // done only after every agent acknowledged a broadcast of the fence
    if (i_done) assume (b_done_r);
  end

  // WALKER POOL
  // A walk-done carries the pool's epoch, which is the last broadcast's, and
  // from the cycle after B no walk-done has the old leaf. The old leaf comes
  // only from memory as it was before the change (pool contract).
  logic [EPOCH_W-1:0] walk_distance;

  assign walk_distance = epoch_r - i_walk_done_epoch;

  always_comb begin
    if (i_walk_done) begin
      assume (walk_distance == '0);
      if (watched_r) assume (!i_walk_done_old);
    end
  end

  // MISS TRACKER
  // An answer under the age limit is offered at most two broadcasts old, and
  // after B one with the old leaf is offered only with an epoch older than B
  // (tracker contract). The tracker's own assumptions are the pool's contract
  // above.
  logic [EPOCH_W-1:0] offer_distance;
  logic               offer_young;

  assign offer_distance = epoch_r - i_offer_epoch;
  assign offer_young    = i_offer_age < ANSWER_AGE_W'(ANSWER_AGE_LIMIT);

  always_comb begin
    if (!i_offer_valid) assume (!i_take);
    if (i_offer_valid && offer_young) begin
      assume (offer_distance <= 2);
      if (watched_r && i_offer_old) assume (offer_distance > since_r);
    end
  end

  // SCHEDULER
  // A taken answer reaches the page's home bank in the next cycle, unchanged.
  logic                    fill_valid_r;
  logic                    fill_old_r;
  logic [EPOCH_W-1:0]      fill_epoch_r;
  logic [ANSWER_AGE_W-1:0] fill_age_r;

  always @(posedge i_clk) begin
    fill_valid_r <= rst_n && i_take;
    fill_old_r   <= i_offer_old;
    fill_epoch_r <= i_offer_epoch;
    fill_age_r   <= i_offer_age;
  end

  // L2 BANK
  // Every answer carries the last broadcast's epoch or the one before, and
  // after B one with the old leaf carries an epoch older than B (bank
  // contract). Its assumptions are checked on the fills that reach it.
  logic [EPOCH_W-1:0] fill_distance;
  logic [EPOCH_W-1:0] rsp_distance;

  assign fill_distance = epoch_r - fill_epoch_r;
  assign rsp_distance  = epoch_r - i_rsp_epoch;

  always_comb begin
    if (i_rsp_valid) begin
      assume (rsp_distance <= 1);
      if (watched_r && i_rsp_old) assume (rsp_distance > since_r);
    end
  end

  always @(posedge i_clk) begin
    if (rst_n && fill_valid_r && fill_age_r < ANSWER_AGE_W'(ANSWER_AGE_LIMIT)) begin
      a_bank_fill_recent : assert (fill_distance <= 3);
      if (watched_r && fill_old_r) a_bank_fill_older : assert (fill_distance > since_r);
    end
  end

  // RESPONSE NETWORK
  // A bank answer reaches its L1s one cycle later with its own epoch and
  // result (response network proof).
  logic               l1_fill_valid_r;
  logic               l1_fill_old_r;
  logic [EPOCH_W-1:0] l1_fill_epoch_r;
  logic [EPOCH_W-1:0] l1_fill_distance;

  always @(posedge i_clk) begin
    l1_fill_valid_r <= rst_n && i_rsp_valid;
    l1_fill_old_r   <= i_rsp_old;
    l1_fill_epoch_r <= i_rsp_epoch;
  end

  assign l1_fill_distance = epoch_r - l1_fill_epoch_r;

  always @(posedge i_clk) begin
    if (rst_n && l1_fill_valid_r) begin
      a_l1_fill_recent : assert (l1_fill_distance <= 2);
      if (watched_r && l1_fill_old_r) a_l1_fill_older : assert (l1_fill_distance > since_r);
    end
  end

  // L1
  // From the cycle after its acknowledge of B, the L1 answers nothing with
  // the old leaf (L1 contract).
  always_comb begin
    if (i_answer && l1_acked_r[0]) assume (!i_answer_old);
  end

  // PROPERTY
  // A lookup accepted after core 0's fence is done never gets the old leaf.
  // One lookup is followed, and it is answered at least a cycle after it is
  // accepted.
  logic done_seen_r;
  logic follow_r;

  always @(posedge i_clk) begin
    if (!rst_n) begin
      done_seen_r <= 1'b0;
      follow_r    <= 1'b0;
    end else begin
      if (i_done) done_seen_r <= 1'b1;
      if (i_accept && done_seen_r) follow_r <= 1'b1;
      else if (i_answer) follow_r <= 1'b0;
    end
  end

  always @(posedge i_clk) begin
    if (rst_n && follow_r && i_answer) a_no_stale_answer : assert (!i_answer_old);
  end

  // INVARIANTS
  always @(posedge i_clk) begin
    if (rst_n) begin
      assert (since_r <= SINCE_MAX);
      if (!watched_r) assert (since_r == '0 && !owed_b_r && !b_done_r && l1_acked_r == '0);
      if (owed_b_r) assert (watched_r && since_r == '0 && !b_done_r);
      if (b_done_r) assert (watched_r && l1_acked_r == '1);
      if (owed_b_r) assert (l1_acked_r == ~owed_r[NUM_L1S-1:0]);
      if (done_seen_r) assert (b_done_r);
      if (follow_r) assert (done_seen_r);
      if (watched_r) assert (written_r);
    end
  end

  // COVER
  always @(posedge i_clk) begin
    if (rst_n) begin
      c_answer_after_done : cover (follow_r && i_answer);
      c_old_fill_after_b : cover (watched_r && l1_fill_valid_r && l1_fill_old_r);
    end
  end

`ifndef SYNTHESIS
  p_no_stale_answer :
  assert property (@(posedge i_clk) disable iff (!rst_n) follow_r && i_answer |-> !i_answer_old);
  p_l1_fill_older :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    l1_fill_valid_r && watched_r && l1_fill_old_r |-> l1_fill_distance > since_r);
`endif

endmodule
