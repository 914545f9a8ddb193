// Second matching stage of the scheduler: bank order and the short candidate list of every bank.
module hs_sched_rank #(
    parameter  int unsigned NUM_PORTS   = hs_pkg::NUM_PORTS,
    parameter  int unsigned NUM_BANKS   = hs_pkg::NUM_BANKS,
    parameter  int unsigned QUEUE_DEPTH = hs_pkg::PORT_QUEUE_DEPTH,
    parameter  int unsigned NOMINEES    = 2,
    parameter  int unsigned KEY_W       = 15,
    localparam int unsigned BANK_W      = $clog2(NUM_BANKS),
    localparam int unsigned SLOT_W      = $clog2(QUEUE_DEPTH),
    localparam int unsigned COUNT_W     = $clog2(NUM_PORTS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [NUM_PORTS-1:0][NOMINEES-1:0] i_nominee_taken,  // granted last cycle
    input logic [NUM_PORTS-1:0][NOMINEES-1:0][SLOT_W-1:0] i_nominee_slot,
    input logic [NUM_PORTS-1:0][NOMINEES-1:0][NUM_BANKS-1:0] i_nominee_to_bank,  // valid and bank
    input logic [NUM_PORTS-1:0][NOMINEES-1:0][NUM_BANKS-1:0] i_nominee_to_bank_copy,
    input logic [NUM_PORTS-1:0][NOMINEES-1:0][NOMINEES-1:0][NUM_BANKS-1:0] i_nominee_rival,  // [p][n][m][b]
    input logic [NUM_PORTS-1:0][NOMINEES-1:0][KEY_W-1:0] i_nominee_key_nxt,
    input logic [NUM_BANKS-1:0][COUNT_W-1:0] i_bank_count,
    output logic [NUM_BANKS-1:0][BANK_W-1:0] o_position_bank,
    output logic [NUM_BANKS-1:0][NUM_BANKS-1:0] o_list_valid,  // [position][rank]
    output logic [NUM_BANKS-1:0][NUM_BANKS-1:0][NUM_PORTS-1:0] o_list_port,  // one-hot
    output logic [NUM_BANKS-1:0][NUM_BANKS-1:0][NOMINEES-1:0] o_list_nominee,  // one-hot
    output logic [NUM_BANKS-1:0][NUM_BANKS-1:0][NUM_PORTS-1:0] o_bank_list_port,  // [bank][rank]
    output logic [NUM_BANKS-1:0][NUM_BANKS-1:0][SLOT_W-1:0] o_bank_list_slot,
    output logic [NUM_BANKS-1:0][NUM_PORTS-1:0][SLOT_W-1:0] o_candidate_slot  // [bank][port]
);

  // BANK ROTATION
  logic [BANK_W-1:0] rotation_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rotation_r <= '0;
    else rotation_r <= rotation_r + BANK_W'(1);
  end

  // KEY COMPARES
  // Keys are compared a cycle early, on the next nominations, and the results
  // are registered in place of the keys. The compares and their wide fan-out
  // would not fit in front of the ranking. The two nominees of one port are
  // compared in their queue.
  logic [NUM_PORTS-1:0][NOMINEES-1:0][NUM_PORTS-1:0][NOMINEES-1:0] key_above_nxt;  // [q][m][p][n]
  logic [NUM_PORTS-1:0][NOMINEES-1:0][NUM_PORTS-1:0][NOMINEES-1:0] key_above;

  always_comb begin
    key_above_nxt = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int n = 0; n < NOMINEES; n++) begin
        for (int q = 0; q < NUM_PORTS; q++) begin
          for (int m = 0; m < NOMINEES; m++) begin
            if (q != p)
              key_above_nxt[q][m][p][n] = i_nominee_key_nxt[q][m] > i_nominee_key_nxt[p][n];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    key_above <= key_above_nxt;
  end

  // CANDIDATE PER PORT AND BANK
  // Nominees granted last cycle are still named by the queues, so they are
  // dropped here and the lists keep room for live candidates. The queues
  // decode the banks and the rival nominees a cycle ahead, which leaves only
  // the grant to apply. The second copy of the choice feeds the compares in
  // which the port is the rival, to halve the load on each copy.
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0][NOMINEES-1:0] for_bank;
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0][NOMINEES-1:0] choice;  // one-hot nominee
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0][NOMINEES-1:0] rival_choice;  // copy of choice
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0]               candidate;
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0][  SLOT_W-1:0] candidate_slot;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        candidate_slot[b][p] = '0;
        for (int n = 0; n < NOMINEES; n++) begin
          for_bank[b][p][n] = i_nominee_to_bank[p][n][b] && !i_nominee_taken[p][n];
          rival_choice[b][p][n] = i_nominee_to_bank_copy[p][n][b] && !i_nominee_taken[p][n];
          for (int m = 0; m < NOMINEES; m++) begin
            if (i_nominee_rival[p][n][m][b] && !i_nominee_taken[p][m]) rival_choice[b][p][n] = 1'b0;
          end
        end
        for (int n = 0; n < NOMINEES; n++) begin
          choice[b][p][n] = for_bank[b][p][n];
          for (int m = 0; m < NOMINEES; m++) begin
            if (i_nominee_rival[p][n][m][b] && !i_nominee_taken[p][m]) choice[b][p][n] = 1'b0;
          end
          if (choice[b][p][n]) candidate_slot[b][p] = candidate_slot[b][p] | i_nominee_slot[p][n];
        end
        candidate[b][p] = |for_bank[b][p];
      end
    end
  end

  // RANK WITHIN EACH BANK
  // Keys differ between ports in their rotating tie field, so ranks are distinct.
  // Only the first NUM_BANKS ranks are listed, so the ports ahead are counted
  // in a tree of thermometer codes that saturates there, in place of an adder.
  localparam int unsigned LEAVES = 1 << $clog2(NUM_PORTS);

  function automatic logic [NUM_BANKS:0] count_ahead(logic [NUM_PORTS-1:0] ports);
    logic [LEAVES-1:0][NUM_BANKS:0] level;
    for (int l = 0; l < LEAVES; l++) begin
      level[l] = (NUM_BANKS + 1)'(1);
      if (l < NUM_PORTS && ports[l]) level[l][1] = 1'b1;
    end
    for (int width = LEAVES >> 1; width >= 1; width = width >> 1) begin
      for (int l = 0; l < width; l++) begin
        logic [NUM_BANKS:0] merged;
        merged = '0;
        for (int j = 0; j <= NUM_BANKS; j++) begin
          for (int a = 0; a <= j; a++) begin
            merged[j] = merged[j] | (level[2*l][a] && level[2*l+1][j-a]);
          end
        end
        level[l] = merged;
      end
    end
    return level[0];
  endfunction

  logic [NUM_BANKS-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] ahead_of;  // [b][p][q]
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0][  NUM_BANKS:0] ahead;  // [b][p][r]: at least r ahead
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0][NUM_PORTS-1:0] list_port;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0][   SLOT_W-1:0] list_slot;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0][ NOMINEES-1:0] list_nominee;
  logic                                               above;

  always_comb begin
    above = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int q = 0; q < NUM_PORTS; q++) begin
          above = 1'b0;
          for (int m = 0; m < NOMINEES; m++) begin
            for (int n = 0; n < NOMINEES; n++) begin
              above = above | (rival_choice[b][q][m] && choice[b][p][n] && key_above[q][m][p][n]);
            end
          end
          ahead_of[b][p][q] = q != p && above;
        end
        ahead[b][p] = count_ahead(ahead_of[b][p]);
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int r = 0; r < NUM_BANKS; r++) begin
        list_slot[b][r]    = '0;
        list_nominee[b][r] = '0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          list_port[b][r][p] = candidate[b][p] && ahead[b][p][r] && !ahead[b][p][r+1];
          if (list_port[b][r][p]) begin
            list_slot[b][r]    = list_slot[b][r] | candidate_slot[b][p];
            list_nominee[b][r] = list_nominee[b][r] | choice[b][p];
          end
        end
      end
    end
  end

  // BANK ORDER
  // Fewest candidates first, and equal counts in an order that rotates every cycle.
  logic [NUM_BANKS-1:0][BANK_W-1:0] tie;
  logic [NUM_BANKS-1:0][BANK_W-1:0] position;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      tie[b] = BANK_W'(b) - rotation_r;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      position[b] = '0;
      for (int c = 0; c < NUM_BANKS; c++) begin
        if (i_bank_count[c] < i_bank_count[b]
            || (i_bank_count[c] == i_bank_count[b] && tie[c] < tie[b])) begin
          position[b] = position[b] + BANK_W'(1);
        end
      end
    end
  end

  // LISTS BY POSITION
  logic [NUM_BANKS-1:0][   BANK_W-1:0]                position_bank_nxt;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0]                list_valid_nxt;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0][NUM_PORTS-1:0] list_port_nxt;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0][ NOMINEES-1:0] list_nominee_nxt;

  always_comb begin
    position_bank_nxt = '0;
    list_port_nxt     = '0;
    list_nominee_nxt  = '0;
    for (int k = 0; k < NUM_BANKS; k++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (position[b] == BANK_W'(k)) begin
          position_bank_nxt[k] = position_bank_nxt[k] | BANK_W'(b);
          list_port_nxt[k]     = list_port_nxt[k] | list_port[b];
          list_nominee_nxt[k]  = list_nominee_nxt[k] | list_nominee[b];
        end
      end
      for (int r = 0; r < NUM_BANKS; r++) begin
        list_valid_nxt[k][r] = |list_port_nxt[k][r];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_list_valid <= '0;
    end else begin
      o_list_valid <= list_valid_nxt;
    end
  end

  // The lists are also kept by bank, for the payload reads and the grants, so
  // that those wide loads stay off the registers that start the resolution.
  always_ff @(posedge i_clk) begin
    o_position_bank  <= position_bank_nxt;
    o_list_port      <= list_port_nxt;
    o_list_nominee   <= list_nominee_nxt;
    o_bank_list_port <= list_port;
    o_bank_list_slot <= list_slot;
    o_candidate_slot <= candidate_slot;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_choice_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rival_choice == choice);

  logic [NUM_BANKS-1:0] position_seen;

  always_comb begin
    position_seen = '0;
    for (int k = 0; k < NUM_BANKS; k++) begin
      position_seen[o_position_bank[k]] = 1'b1;
    end
  end

  a_order_permutation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> &position_seen);

  for (genvar k = 0; k < NUM_BANKS; k++) begin : g_assert_position
    for (genvar r = 0; r < NUM_BANKS; r++) begin : g_assert_rank
      a_list_onehot :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_list_port[k][r]));
      if (r > 0) begin : g_packed
        a_list_packed :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          o_list_valid[k][r] |-> o_list_valid[k][r-1]);
      end
    end
  end
`endif

endmodule
