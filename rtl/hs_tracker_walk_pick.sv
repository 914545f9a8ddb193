// Oldest-first choice of the queued miss-tracker entry to walk, and the walk request register.
module hs_tracker_walk_pick
  import hs_pkg::TRACKER_W;
#(
    parameter int unsigned ENTRIES = 32,
    parameter int unsigned KEY_W   = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // ENTRIES
    input logic [ENTRIES-1:0] i_queued,
    input logic [ENTRIES-1:0] i_requeue,  // queued again this cycle
    input logic i_alloc,  // the free pick is queued this cycle
    input logic i_alloc_write,  // a miss is present, the pick may be queued
    input logic [ENTRIES-1:0] i_free_pick,
    input logic [ENTRIES-1:0][KEY_W-1:0] i_key,
    output logic [ENTRIES-1:0] o_pick,  // chosen a cycle ahead
    output logic o_load,  // the pick enters the request register
    output logic [ENTRIES-1:0] o_request,  // the entry in the request register, one-hot

    // WALK REQUEST
    output logic                 o_valid,
    input  logic                 i_ready,
    output logic                 o_fire,
    output logic [TRACKER_W-1:0] o_entry,
    output logic [    KEY_W-1:0] o_key
);

  localparam int unsigned INDEX_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;

  logic [  ENTRIES-1:0] pick_r;
  logic [  ENTRIES-1:0] pick_nxt;
  logic [  INDEX_W-1:0] pick_index;
  logic [TRACKER_W-1:0] pick_entry;
  logic [  ENTRIES-1:0] queued_behind;
  logic [  ENTRIES-1:0] oldest_behind;
  logic                 valid_r;

  // PICK
  // The age matrix picks the oldest entry behind the current pick, so the next
  // pick is ready when the current one leaves. Entries queued now are younger
  // than every other, so they are picked only when no other entry is queued.
  assign queued_behind = i_queued & ~pick_r;

  assign o_fire = valid_r && i_rst_n && i_ready;
  assign o_load = (!valid_r || o_fire) && (|pick_r);

  // The entry allocated now is merged last, because its select comes late.
  // It goes first when it lies below every other entry queued now.
  logic [ENTRIES-1:0] requeue_first;
  logic               requeue_any;
  logic               alloc_lowest;
  logic [ENTRIES-1:0] below_free_pick;
  logic [ENTRIES-1:0] enqueue_first;

  hs_first_one #(
      .WIDTH(ENTRIES)
  ) u_requeue_first (
      .i_bits (i_requeue),
      .o_first(requeue_first),
      .o_any  (requeue_any)
  );

  // Prefix OR from the top, in log depth
  always_comb begin
    below_free_pick = i_free_pick >> 1;
    for (int shift = 1; shift < ENTRIES; shift = shift * 2) begin
      below_free_pick = below_free_pick | (below_free_pick >> shift);
    end
  end

  assign alloc_lowest  = (i_requeue & below_free_pick) == '0;
  assign enqueue_first = (i_alloc && alloc_lowest) ? i_free_pick : requeue_first;

  // The age matrix takes the entry to allocate next as queued whenever a miss
  // is present. It is free until then, and it rewrites its row and column when
  // it is really queued, so the late allocate decision stays off the matrix.
  logic [ENTRIES-1:0] age_enqueue;

  assign age_enqueue = i_requeue | (i_alloc_write ? i_free_pick : '0);

  hs_tracker_age #(
      .ENTRIES(ENTRIES)
  ) u_age (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_enqueue(age_enqueue),
      .i_queued (queued_behind),
      .o_oldest (oldest_behind)
  );

  always_comb begin
    pick_nxt = pick_r;
    if (o_load || !(|pick_r)) begin
      pick_nxt = (|queued_behind) ? oldest_behind : enqueue_first;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_r <= '0;
    end else begin
      pick_r <= pick_nxt;
    end
  end

  assign o_pick = pick_r;

  // REQUEST REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else if (!valid_r || o_fire) begin
      valid_r <= |pick_r;
    end
  end

  hs_onehot_index #(
      .WIDTH(ENTRIES)
  ) u_pick_index (
      .i_one_hot(pick_r),
      .o_index  (pick_index)
  );

  always_comb begin
    pick_entry              = '0;
    pick_entry[INDEX_W-1:0] = pick_index;
  end

  // The payload follows the pick whenever the register is free, valid or not,
  // which keeps the pick test off its enables.
  always_ff @(posedge i_clk) begin
    if (!valid_r || i_ready) begin
      o_entry <= pick_entry;
      o_key   <= i_key[pick_index];
    end
  end

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      o_request[entry] = (o_entry == TRACKER_W'(entry));
    end
  end

  assign o_valid = valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [ENTRIES-1:0] enqueue;

  assign enqueue = i_requeue | (i_alloc ? i_free_pick : '0);

  a_pick_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      pick_r
  ) && ((pick_r & ~i_queued) == '0) && ((|i_queued) == (|pick_r)));
  a_enqueue_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc || requeue_any |-> enqueue_first == (enqueue & (-enqueue)));
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && valid_r && !i_ready |=> valid_r);
  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && valid_r && !i_ready |=> $stable(
      o_entry
  ) && $stable(
      o_key
  ));
`endif

endmodule
