// Final matching stage of the scheduler: banks resolved in order, walk answer placement and the bank slot registers.
module hs_sched_resolve #(
    parameter  int unsigned NUM_PORTS   = hs_pkg::NUM_PORTS,
    parameter  int unsigned NUM_BANKS   = hs_pkg::NUM_BANKS,
    parameter  int unsigned QUEUE_DEPTH = hs_pkg::PORT_QUEUE_DEPTH,
    localparam int unsigned BANK_W      = $clog2(NUM_BANKS),
    localparam int unsigned SLOT_W      = $clog2(QUEUE_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [NUM_BANKS-1:0][BANK_W-1:0] i_position_bank,
    input logic [NUM_BANKS-1:0][NUM_BANKS-1:0] i_list_valid,
    input logic [NUM_BANKS-1:0][NUM_BANKS-1:0][NUM_PORTS-1:0] i_list_port,
    input logic [NUM_BANKS-1:0][NUM_BANKS-1:0][SLOT_W-1:0] i_list_slot,
    input logic [NUM_BANKS-1:0] i_slot_open,
    input logic i_walk_ans_valid,
    output logic o_walk_ans_ready,
    input hs_pkg::walk_ans_t i_walk_ans,
    output logic [NUM_PORTS-1:0][QUEUE_DEPTH-1:0] o_dequeue,  // one-hot slot per port
    input hs_pkg::miss_req_t [NUM_PORTS-1:0] i_dequeue_miss,
    output logic [NUM_PORTS-1:0] o_grant_valid,  // registered grants
    output logic [NUM_PORTS-1:0][SLOT_W-1:0] o_grant_slot,
    output logic [NUM_BANKS-1:0] o_lookup_valid,
    output hs_pkg::bank_req_t [NUM_BANKS-1:0] o_lookup,
    output logic [NUM_BANKS-1:0] o_fill_valid,
    output hs_pkg::walk_ans_t o_fill
);

  localparam int unsigned PORT_W = hs_pkg::PORT_W;

  // Outcomes of the earlier positions, as a bit per position
  localparam int unsigned COMBOS = 1 << (NUM_BANKS - 1);

  // SAME PORT ACROSS POSITIONS
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0][NUM_BANKS-1:0][NUM_BANKS-1:0] same_port;  // [k][i][j][m]

  always_comb begin
    same_port = '0;
    for (int k = 1; k < NUM_BANKS; k++) begin
      for (int i = 0; i < NUM_BANKS; i++) begin
        for (int j = 0; j < k; j++) begin
          for (int m = 0; m < NUM_BANKS; m++) begin
            same_port[k][i][j][m] = |(i_list_port[k][i] & i_list_port[j][m]);
          end
        end
      end
    end
  end

  // ENTRY MASKS
  // An entry granted in the previous cycle is still listed. A waiter of the
  // walk answer is masked in variant 1, which is used when the answer is placed.
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] entry_granted;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] entry_waiter;
  logic [1:0][NUM_BANKS-1:0][NUM_BANKS-1:0] entry_free;  // [variant][k][i]

  always_comb begin
    for (int k = 0; k < NUM_BANKS; k++) begin
      for (int i = 0; i < NUM_BANKS; i++) begin
        entry_granted[k][i] = 1'b0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (i_list_port[k][i][p] && o_grant_valid[p] && o_grant_slot[p] == i_list_slot[k][i]) begin
            entry_granted[k][i] = 1'b1;
          end
        end
        entry_waiter[k][i]  = |(i_list_port[k][i] & i_walk_ans.waiters.valid[NUM_PORTS-1:0]);
        entry_free[0][k][i] = i_list_valid[k][i] && !entry_granted[k][i];
        entry_free[1][k][i] = entry_free[0][k][i] && !entry_waiter[k][i];
      end
    end
  end

  // PICKS FOR EVERY OUTCOME OF THE EARLIER POSITIONS
  // Slot-open arrives late, so each position is resolved for every pattern of
  // grants at the positions before it, and the real pattern selects at the end.
  logic [          1:0][NUM_BANKS-1:0][COMBOS-1:0][NUM_BANKS-1:0] pick;  // [variant][k][combo][i]
  logic [          1:0][NUM_BANKS-1:0][COMBOS-1:0]                pick_any;
  logic [NUM_BANKS-1:0]                                           eligible;
  logic [NUM_BANKS-1:0]                                           blocked;

  always_comb begin
    pick     = '0;
    pick_any = '0;
    eligible = '0;
    blocked  = '0;
    for (int v = 0; v < 2; v++) begin
      for (int k = 0; k < NUM_BANKS; k++) begin
        for (int c = 0; c < (1 << k); c++) begin
          for (int i = 0; i < NUM_BANKS; i++) begin
            blocked[i] = 1'b0;
            for (int j = 0; j < k; j++) begin
              if (c[j]) begin
                blocked[i] = blocked[i] | (|(pick[v][j][c&((1<<j)-1)] & same_port[k][i][j]));
              end
            end
            eligible[i] = entry_free[v][k][i] && !blocked[i];
          end
          for (int i = NUM_BANKS - 1; i >= 0; i--) begin
            if (eligible[i]) pick[v][k][c] = NUM_BANKS'(1) << i;
          end
          pick_any[v][k][c] = |eligible;
        end
      end
    end
  end

  // WALK ANSWER PLACEMENT
  logic [   BANK_W-1:0] answer_bank;
  logic                 place;
  logic [NUM_BANKS-1:0] bank_enable;

  assign answer_bank      = i_walk_ans.tag.vpn[BANK_W-1:0];
  assign place            = i_walk_ans_valid && i_slot_open[answer_bank] && i_rst_n;
  assign o_walk_ans_ready = place;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_enable[b] = i_slot_open[b] && !(i_walk_ans_valid && answer_bank == BANK_W'(b));
    end
  end

  // RESOLUTION IN BANK ORDER
  logic        [NUM_BANKS-1:0]                position_granted;
  logic        [NUM_BANKS-1:0][NUM_BANKS-1:0] chosen;  // [k][i]
  int unsigned                                combo;

  always_comb begin
    position_granted = '0;
    chosen           = '0;
    combo            = 0;
    for (int k = 0; k < NUM_BANKS; k++) begin
      combo = int'(position_granted) & ((1 << k) - 1);
      position_granted[k] = bank_enable[i_position_bank[k]] && pick_any[place][k][combo];
      if (position_granted[k]) chosen[k] = pick[place][k][combo];
    end
  end

  // GRANTS BY PORT AND BY BANK
  logic [NUM_BANKS-1:0]                lookup_valid_nxt;
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] bank_port;
  logic [NUM_PORTS-1:0]                grant_valid_nxt;
  logic [NUM_PORTS-1:0][   SLOT_W-1:0] grant_slot_nxt;

  always_comb begin
    lookup_valid_nxt = '0;
    bank_port        = '0;
    o_dequeue        = '0;
    grant_slot_nxt   = '0;
    for (int k = 0; k < NUM_BANKS; k++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (i_position_bank[k] == BANK_W'(b))
          lookup_valid_nxt[b] = lookup_valid_nxt[b] | position_granted[k];
      end
      for (int i = 0; i < NUM_BANKS; i++) begin
        if (chosen[k][i]) begin
          bank_port[i_position_bank[k]] = bank_port[i_position_bank[k]] | i_list_port[k][i];
          for (int p = 0; p < NUM_PORTS; p++) begin
            if (i_list_port[k][i][p]) begin
              o_dequeue[p][i_list_slot[k][i]] = 1'b1;
              grant_slot_nxt[p] = grant_slot_nxt[p] | i_list_slot[k][i];
            end
          end
        end
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      grant_valid_nxt[p] = |o_dequeue[p];
    end
  end

  // LOOKUP PAYLOADS
  hs_pkg::bank_req_t [NUM_BANKS-1:0] lookup_nxt;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      lookup_nxt[b] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (bank_port[b][p]) begin
          lookup_nxt[b].port = lookup_nxt[b].port | PORT_W'(p);
          lookup_nxt[b].miss = lookup_nxt[b].miss | i_dequeue_miss[p];
        end
      end
    end
  end

  // BANK SLOT REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_lookup_valid <= '0;
      o_fill_valid   <= '0;
      o_grant_valid  <= '0;
    end else begin
      o_lookup_valid <= lookup_valid_nxt;
      o_fill_valid   <= place ? NUM_BANKS'(1) << answer_bank : '0;
      o_grant_valid  <= grant_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    o_lookup     <= lookup_nxt;
    o_grant_slot <= grant_slot_nxt;
    if (place) o_fill <= i_walk_ans;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NUM_PORTS-1:0][BANK_W:0] port_grants;
  logic [NUM_PORTS-1:0]           answer_waiters;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_grants[p] = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        port_grants[p] = port_grants[p] + (BANK_W + 1)'(bank_port[b][p]);
      end
    end
  end

  assign answer_waiters = i_walk_ans.waiters.valid[NUM_PORTS-1:0];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_assert_port
    a_one_grant_per_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) port_grants[p] <= (BANK_W + 1)'(1));
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_assert_bank
    a_open_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup_valid_nxt[b] |-> i_slot_open[b]);

    a_bank_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        bank_port[b]
    ) && (lookup_valid_nxt[b] == |bank_port[b]));
  end

  a_one_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_fill_valid));

  a_lookup_or_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_lookup_valid & o_fill_valid) == '0);

  a_fill_open_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) place |-> i_slot_open[answer_bank]);

  // An L1 must never get a hit answer and a walk answer in one cycle
  a_waiter_masked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    place |-> (grant_valid_nxt & answer_waiters) == '0);

  // Waiters may still join an answer on offer, so they only have to grow.
  a_walk_ans_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk_ans_valid && !o_walk_ans_ready |=> i_walk_ans_valid
      && $stable(i_walk_ans.entry) && $stable(i_walk_ans.epoch) && $stable(i_walk_ans.tag)
      && $stable(i_walk_ans.result)
      && ((i_walk_ans.waiters.valid & $past(i_walk_ans.waiters.valid))
          == $past(i_walk_ans.waiters.valid)));

  a_credit_with_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      o_grant_valid
  ) == $countones(
      o_lookup_valid
  ));
`endif

endmodule
