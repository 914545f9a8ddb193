// Final matching stage of the scheduler: banks resolved in order, walk answer placement and the bank slot registers.
module hs_sched_resolve #(
    parameter  int unsigned NUM_PORTS   = hs_pkg::NUM_PORTS,
    parameter  int unsigned NUM_BANKS   = hs_pkg::NUM_BANKS,
    parameter  int unsigned QUEUE_DEPTH = hs_pkg::PORT_QUEUE_DEPTH,
    parameter  int unsigned NOMINEES    = 2,
    localparam int unsigned BANK_W      = $clog2(NUM_BANKS),
    localparam int unsigned SLOT_W      = $clog2(QUEUE_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [NUM_BANKS-1:0][BANK_W-1:0] i_position_bank,
    input logic [NUM_BANKS-1:0][NUM_BANKS-1:0] i_list_valid,
    input logic [NUM_BANKS-1:0][NUM_BANKS-1:0][NUM_PORTS-1:0] i_list_port,
    input logic [NUM_BANKS-1:0][NUM_BANKS-1:0][NOMINEES-1:0] i_list_nominee,  // one-hot
    input logic [NUM_PORTS-1:0][NOMINEES-1:0][SLOT_W-1:0] i_nominee_slot,  // sources of the next lists
    input logic [NUM_BANKS-1:0][NUM_BANKS-1:0][NUM_PORTS-1:0] i_bank_list_port,  // [bank][rank]
    input logic [NUM_BANKS-1:0][NUM_BANKS-1:0][SLOT_W-1:0] i_bank_list_slot,
    input logic [NUM_BANKS-1:0][NUM_PORTS-1:0][SLOT_W-1:0] i_candidate_slot,  // [bank][port]
    input logic [NUM_BANKS-1:0] i_slot_open_next,  // the bank offers its slot after next
    input logic [NUM_BANKS-1:0] i_urgent_bank,  // an urgent request waits for the bank
    input logic i_walk_ans_valid,
    output logic o_walk_ans_ready,
    input hs_pkg::walk_ans_t i_walk_ans,
    output logic [NUM_PORTS-1:0][QUEUE_DEPTH-1:0] o_dequeue,  // one-hot slot per port
    input hs_pkg::miss_req_t [NUM_PORTS-1:0][QUEUE_DEPTH-1:0] i_queue_entry,
    output logic [NUM_PORTS-1:0] o_grant_valid,  // registered grants
    output logic [NUM_PORTS-1:0][SLOT_W-1:0] o_grant_slot,
    output logic [NUM_BANKS-1:0] o_lookup_valid,
    output hs_pkg::bank_req_t [NUM_BANKS-1:0] o_lookup,
    output logic [NUM_BANKS-1:0] o_fill_valid,
    output hs_pkg::walk_ans_t o_fill
);

  localparam int unsigned PORT_W = hs_pkg::PORT_W;

  // A position ends with one of its entries chosen, or none
  localparam int unsigned STATES = NUM_BANKS + 1;
  localparam int unsigned CASES = STATES ** (NUM_BANKS - 1);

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

  // BANK SLOTS
  // Every bank says a cycle ahead whether it will offer its next slot, and
  // the offer is registered here together with the write slot of a fill and
  // the answer hold. The matching then starts from flops of this stage, and
  // the bank's signal only passes one gate before them.
  logic [NUM_BANKS-1:0] bank_open_r;  // a lookup or fill may go to the bank now
  logic [NUM_BANKS-1:0] bank_open_nxt;
  logic [NUM_BANKS-1:0] answer_open_r;  // a walk answer may go to the bank now
  logic [NUM_BANKS-1:0] answer_open_nxt;

  // WRITE SLOT OF A FILL
  // A fill that can be cached writes in the slot after it, which the bank
  // leaves open, so the bank is closed here for one cycle.
  logic [NUM_BANKS-1:0] fill_write_r;
  logic [NUM_BANKS-1:0] fill_write_nxt;

  // ANSWER TURN
  // After a fill, a bank that an urgent request waits for keeps its next
  // usable slot for a lookup, so walk answers cannot keep an urgent request
  // out. The hold ends after that one slot whether a lookup took it or not,
  // which bounds the wait of an answer to two usable slots. The hold and the
  // write slot both close the bank to answers in one register, to keep the
  // ready short.
  logic [NUM_BANKS-1:0] fill_last_r;  // a fill was the last use of the bank
  logic [NUM_BANKS-1:0] fill_last_nxt;
  logic [NUM_BANKS-1:0] answer_hold_r;
  logic [NUM_BANKS-1:0] answer_hold_nxt;
  logic [NUM_BANKS-1:0] lookup_valid_nxt;

  // WALK ANSWER PLACEMENT
  // The ready is an AND-OR of the answer's one-hot bank with registers,
  // without the late reset input, because the tracker's answer register
  // waits on it. Its valid is low in reset.
  logic [NUM_BANKS-1:0] answer_bank;  // one-hot
  logic [NUM_BANKS-1:0] place_bank;  // the answer goes to this bank now
  logic                 place;

  assign answer_bank      = i_walk_ans.bank[NUM_BANKS-1:0];
  assign place            = i_walk_ans_valid && |(answer_bank & answer_open_r);
  assign place_bank       = place ? answer_bank : '0;
  assign o_walk_ans_ready = place;

  always_comb begin
    fill_write_nxt = (i_walk_ans.result.fault == hs_pkg::FAULT_NONE) ? place_bank : '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (place_bank[b]) fill_last_nxt[b] = 1'b1;
      else if (lookup_valid_nxt[b] || (bank_open_r[b] && answer_hold_r[b])) fill_last_nxt[b] = 1'b0;
      else fill_last_nxt[b] = fill_last_r[b];
    end
    answer_hold_nxt = fill_write_nxt | (fill_last_nxt & i_urgent_bank);
    bank_open_nxt   = i_slot_open_next & ~fill_write_nxt;
    answer_open_nxt = i_slot_open_next & ~answer_hold_nxt;
  end

  // ENTRY MASKS
  // An entry granted in the previous cycle is still listed. Its nominee was
  // marked when it was granted, because the current lists were built from the
  // nominations of that cycle. A waiter of the walk answer is masked when
  // the answer is placed, which is known from registers early in the cycle.
  logic [NUM_PORTS-1:0][NOMINEES-1:0] nominee_granted_r;
  logic [NUM_PORTS-1:0][NOMINEES-1:0] nominee_granted_nxt;
  logic [NOMINEES-1:0][NUM_PORTS-1:0] port_granted;  // [n][p]
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0][NOMINEES-1:0] entry_nominee_granted;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] entry_granted;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] entry_waiter;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] entry_free;  // [k][i]

  // The port match is reduced per nominee first, so that each mask is one
  // wide OR from the registers.
  always_comb begin
    for (int n = 0; n < NOMINEES; n++) begin
      for (int p = 0; p < NUM_PORTS; p++) port_granted[n][p] = nominee_granted_r[p][n];
    end
  end

  always_comb begin
    for (int k = 0; k < NUM_BANKS; k++) begin
      for (int i = 0; i < NUM_BANKS; i++) begin
        entry_granted[k][i] = 1'b0;
        for (int n = 0; n < NOMINEES; n++) begin
          entry_nominee_granted[k][i][n] = |(i_list_port[k][i] & port_granted[n]);
          if (i_list_nominee[k][i][n] && entry_nominee_granted[k][i][n]) begin
            entry_granted[k][i] = 1'b1;
          end
        end
        entry_waiter[k][i] = |(i_list_port[k][i] & i_walk_ans.waiters.valid[NUM_PORTS-1:0]);
        entry_free[k][i] = i_list_valid[k][i] && !entry_granted[k][i]
          && !(place && entry_waiter[k][i]);
      end
    end
  end

  // PICKS FOR EVERY CASE OF THE EARLIER POSITIONS
  // Each position takes its first free entry whose port was not chosen before.
  // It is picked here for every case of the positions before it, each chosen
  // entry or none, with the blocking taken from the registered lists alone,
  // so the resolution below is a short select per position.
  logic [NUM_BANKS-1:0][CASES-1:0][NUM_BANKS-1:0] case_pick;  // [k][case][i]
  logic [NUM_BANKS-1:0][STATES-1:0] case_state;  // [j]: one-hot, the last state is none
  logic [NUM_BANKS-1:0] eligible;
  logic carry;

  always_comb begin
    case_pick  = '0;
    case_state = '0;
    eligible   = '0;
    carry      = 1'b0;
    for (int k = 0; k < NUM_BANKS; k++) begin
      for (int j = 0; j < NUM_BANKS; j++) case_state[j] = STATES'(1);
      for (int c = 0; c < STATES ** k; c++) begin
        eligible = entry_free[k];
        for (int j = 0; j < k; j++) begin
          for (int i = 0; i < NUM_BANKS; i++) begin
            for (int m = 0; m < NUM_BANKS; m++) begin
              if (case_state[j][m] && same_port[k][i][j][m]) eligible[i] = 1'b0;
            end
          end
        end
        for (int i = NUM_BANKS - 1; i >= 0; i--) begin
          if (eligible[i]) case_pick[k][c] = NUM_BANKS'(1) << i;
        end

        // next case, counting with position 0 as the lowest digit
        carry = 1'b1;
        for (int j = 0; j < k; j++) begin
          if (carry) begin
            carry = case_state[j][STATES-1];
            case_state[j] = {case_state[j][STATES-2:0], case_state[j][STATES-1]};
          end
        end
      end
    end
  end

  // POSITION OF EACH BANK
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] position_of;  // [b][k]

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int k = 0; k < NUM_BANKS; k++) begin
        position_of[b][k] = i_position_bank[k] == BANK_W'(b);
      end
    end
  end

  // CANDIDATE PAYLOADS
  // Every listed request is read out of its port queue while the banks
  // resolve, so the late grant only selects among a bank's four candidates.
  hs_pkg::miss_req_t [NUM_BANKS-1:0][NUM_PORTS-1:0] port_miss;  // [b][p]
  hs_pkg::bank_req_t [NUM_BANKS-1:0][NUM_BANKS-1:0] candidate;  // [b][i]

  always_comb begin
    candidate = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_miss[b][p] = i_queue_entry[p][i_candidate_slot[b][p]];
      end
      for (int i = 0; i < NUM_BANKS; i++) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (i_bank_list_port[b][i][p]) begin
            candidate[b][i].port = candidate[b][i].port | PORT_W'(p);
            candidate[b][i].miss = candidate[b][i].miss | port_miss[b][p];
          end
        end
      end
    end
  end

  // RESOLUTION IN BANK ORDER
  // Positions resolve in order. Each choice selects among the cases of every
  // later position, which is then one select away from its own choice.
  logic [NUM_BANKS-1:0] bank_enable;
  logic [NUM_BANKS-1:0] position_enable;
  logic [NUM_BANKS-1:0] narrowed[NUM_BANKS][NUM_BANKS][CASES];  // [step][k][case]: one-hot entry
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] position_chosen;  // [k][i]
  logic [NUM_BANKS-1:0][STATES-1:0] position_state;  // [k][state]
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] chosen;  // [b][i]

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_enable[b] = bank_open_r[b] && !place_bank[b];
    end
    for (int k = 0; k < NUM_BANKS; k++) begin
      position_enable[k] = bank_enable[i_position_bank[k]];
    end
  end

  always_comb begin
    narrowed        = '{default: '0};
    position_chosen = '0;
    position_state  = '0;
    chosen          = '0;
    for (int k = 0; k < NUM_BANKS; k++) begin
      for (int c = 0; c < CASES; c++) narrowed[0][k][c] = case_pick[k][c];
    end
    for (int d = 0; d < NUM_BANKS; d++) begin
      if (position_enable[d]) position_chosen[d] = narrowed[d][d][0];
      position_state[d] = {!(|position_chosen[d]), position_chosen[d]};
      if (d + 1 < NUM_BANKS) begin
        for (int k = d + 1; k < NUM_BANKS; k++) begin
          for (int c = 0; c < STATES ** (k - d - 1); c++) begin
            for (int state = 0; state < STATES; state++) begin
              if (position_state[d][state]) begin
                narrowed[d+1][k][c] = narrowed[d+1][k][c] | narrowed[d][k][c*STATES+state];
              end
            end
          end
        end
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int k = 0; k < NUM_BANKS; k++) begin
        if (position_of[b][k]) chosen[b] = chosen[b] | position_chosen[k];
      end
    end
  end

  // GRANTS BY PORT AND BY BANK
  // Each output is an AND-OR of the late bank choice with terms taken from
  // the registered lists.
  logic              [NUM_BANKS-1:0][NUM_PORTS-1:0] bank_port;
  logic              [NUM_PORTS-1:0]                grant_valid_nxt;
  logic              [NUM_PORTS-1:0][   SLOT_W-1:0] grant_slot_nxt;
  hs_pkg::bank_req_t [NUM_BANKS-1:0]                lookup_nxt;

  always_comb begin
    bank_port           = '0;
    o_dequeue           = '0;
    grant_valid_nxt     = '0;
    grant_slot_nxt      = '0;
    nominee_granted_nxt = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      lookup_valid_nxt[b] = |chosen[b];
      for (int i = 0; i < NUM_BANKS; i++) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (chosen[b][i] && i_bank_list_port[b][i][p]) begin
            bank_port[b][p] = 1'b1;
            grant_valid_nxt[p] = 1'b1;
            grant_slot_nxt[p] = grant_slot_nxt[p] | i_bank_list_slot[b][i];
            for (int s = 0; s < QUEUE_DEPTH; s++) begin
              if (i_bank_list_slot[b][i] == SLOT_W'(s)) o_dequeue[p][s] = 1'b1;
            end
            for (int n = 0; n < NOMINEES; n++) begin
              if (i_bank_list_slot[b][i] == i_nominee_slot[p][n]) nominee_granted_nxt[p][n] = 1'b1;
            end
          end
        end
      end
    end
  end

  // LOOKUP PAYLOADS
  always_comb begin
    lookup_nxt = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int i = 0; i < NUM_BANKS; i++) begin
        if (chosen[b][i]) lookup_nxt[b] = lookup_nxt[b] | candidate[b][i];
      end
    end
  end

  // BANK SLOT REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_lookup_valid <= '0;
      o_fill_valid <= '0;
      bank_open_r <= '0;
      answer_open_r <= '0;
      fill_write_r <= '0;
      fill_last_r <= '0;
      answer_hold_r <= '0;
      o_grant_valid <= '0;
      nominee_granted_r <= '0;
    end else begin
      o_lookup_valid <= lookup_valid_nxt;
      o_fill_valid <= place_bank;
      bank_open_r <= bank_open_nxt;
      answer_open_r <= answer_open_nxt;
      fill_write_r <= fill_write_nxt;
      fill_last_r <= fill_last_nxt;
      answer_hold_r <= answer_hold_nxt;
      o_grant_valid <= grant_valid_nxt;
      nominee_granted_r <= nominee_granted_nxt;
    end
  end

  // The fill word is taken in every cycle, so that the late placement only
  // drives the valids. A bank reads it only with its fill valid.
  always_ff @(posedge i_clk) begin
    o_lookup     <= lookup_nxt;
    o_grant_slot <= grant_slot_nxt;
    o_fill       <= i_walk_ans;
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
    assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup_valid_nxt[b] |-> bank_open_r[b]);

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) place |-> |(answer_bank & bank_open_r));

  // the answer's one-hot bank is the home bank of its page
  a_answer_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk_ans_valid |-> i_walk_ans.bank == (hs_pkg::NUM_BANKS)'(1) << i_walk_ans.tag.vpn[BANK_W-1:0]);

  a_answer_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fill_write_r & ~answer_hold_r) == '0);

  // The registered offers are the bank's offer less the write slot, and for
  // answers also less the hold
  logic [NUM_BANKS-1:0] slot_open_q;

  always_ff @(posedge i_clk) begin
    slot_open_q <= i_rst_n ? i_slot_open_next : '0;
  end

  a_bank_open_view :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bank_open_r == (slot_open_q & ~fill_write_r) && answer_open_r == (slot_open_q & ~answer_hold_r));

  a_fill_write_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_write_r == (o_fill_valid & {NUM_BANKS{o_fill.result.fault == hs_pkg::FAULT_NONE}}));

  // An L1 must never get a hit answer and a walk answer in one cycle
  a_waiter_masked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    place |-> (grant_valid_nxt & answer_waiters) == '0);

  // Waiters may still join an answer on offer, so they only have to grow.
  // Its epoch may move forward, by less than half the epoch range, when a
  // broadcast misses it, and its age may change either way.
  localparam int unsigned EPOCH_W = hs_pkg::EPOCH_W;
  localparam logic [EPOCH_W-1:0] EPOCH_HALF = EPOCH_W'(1 << (EPOCH_W - 1));

  a_walk_ans_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk_ans_valid && !o_walk_ans_ready |=> i_walk_ans_valid
      && $stable(
      i_walk_ans.entry
  ) && $stable(
      i_walk_ans.tag
  ) && $stable(
      i_walk_ans.result
  ) && ((i_walk_ans.waiters.valid & $past(
      i_walk_ans.waiters.valid
  )) == $past(
      i_walk_ans.waiters.valid
  )) && i_walk_ans.epoch - $past(
      i_walk_ans.epoch
  ) < EPOCH_HALF);

  // ANSWER WAIT
  // An answer on offer is placed at the latest in the second usable slot of
  // its home bank that it sees.
  logic answer_slot_seen_r;  // the answer on offer let a usable slot pass

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_walk_ans_valid || place) answer_slot_seen_r <= 1'b0;
    else if (|(bank_open_r & answer_bank)) answer_slot_seen_r <= 1'b1;
  end

  a_answer_second_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk_ans_valid && |(bank_open_r & answer_bank) && answer_slot_seen_r |-> place);

  // The slot kept for a lookup ends the hold of an urgent request
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_assert_hold
    a_hold_one_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bank_open_r[b] && answer_hold_r[b] |=> !answer_hold_r[b]);
  end

  a_credit_with_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      o_grant_valid
  ) == $countones(
      o_lookup_valid
  ));
`endif

endmodule
