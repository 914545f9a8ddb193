// Miss queue of one lookup port, with request ageing and the nomination of its two oldest requests.
module hs_sched_queue #(
    parameter  int unsigned NUM_BANKS   = hs_pkg::NUM_BANKS,
    parameter  int unsigned QUEUE_DEPTH = hs_pkg::PORT_QUEUE_DEPTH,
    parameter  int unsigned NOMINEES    = 2,
    parameter  int unsigned PRIO_W      = 4,
    parameter  int unsigned WAIT_W      = 7,
    parameter  int unsigned URGENT_WAIT = 16,
    parameter  bit          INSTRUCTION = 1'b0,
    localparam int unsigned PORT_W      = hs_pkg::PORT_W,
    localparam int unsigned BANK_W      = $clog2(NUM_BANKS),
    localparam int unsigned SLOT_W      = $clog2(QUEUE_DEPTH),
    localparam int unsigned KEY_W       = PRIO_W + WAIT_W + PORT_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_miss_valid,
    input hs_pkg::miss_req_t i_miss,
    input logic [PORT_W-1:0] i_tie,  // rotating port order, higher wins
    input logic [QUEUE_DEPTH-1:0] i_dequeue,  // one-hot slot granted this cycle
    output hs_pkg::miss_req_t [QUEUE_DEPTH-1:0] o_entry,
    output logic [NUM_BANKS-1:0] o_bank_request,  // banks named by the next nominees
    output logic [NUM_BANKS-1:0] o_urgent_bank,  // banks of the urgent requests
    output logic [NOMINEES-1:0] o_nominee_valid,
    output logic [NOMINEES-1:0] o_nominee_taken,  // granted in the cycle they were nominated
    output logic [NOMINEES-1:0][SLOT_W-1:0] o_nominee_slot,
    output logic [NOMINEES-1:0][BANK_W-1:0] o_nominee_bank,
    output logic [NOMINEES-1:0][NUM_BANKS-1:0] o_nominee_to_bank,  // valid and bank as one-hot
    output logic [NOMINEES-1:0][NUM_BANKS-1:0] o_nominee_to_bank_copy,
    output logic [NOMINEES-1:0][NOMINEES-1:0][NUM_BANKS-1:0] o_nominee_rival,  // [n][m][b]: m beats n at b
    output logic [NOMINEES-1:0][KEY_W-1:0] o_nominee_key_nxt  // keys of the next nominees
);

  localparam logic [WAIT_W-1:0] WAIT_MAX = '1;

  // Class weights 4, 2 and 1, kept as exponents
  localparam logic [PRIO_W-1:0] EXP_INSTRUCTION = PRIO_W'(2);
  localparam logic [PRIO_W-1:0] EXP_DATA = PRIO_W'(1);
  localparam logic [PRIO_W-1:0] EXP_PREFETCH = PRIO_W'(0);
  localparam logic [PRIO_W-1:0] PRIO_URGENT = '1;

  function automatic logic [PRIO_W-1:0] bit_length(logic [WAIT_W-1:0] value);
    logic [PRIO_W-1:0] length;
    length = '0;
    for (int unsigned b = 0; b < WAIT_W; b++) begin
      if (value[b]) length = PRIO_W'(b + 1);
    end
    return length;
  endfunction

  // QUEUE STATE
  logic [QUEUE_DEPTH-1:0] valid_r;
  logic [QUEUE_DEPTH-1:0] valid_nxt;
  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] older_r;  // [s][j]: slot j entered before slot s
  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] older_nxt;
  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] rank_r;  // age place before the last dequeue
  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] rank_nxt;
  logic [QUEUE_DEPTH-1:0][WAIT_W-1:0] wait_r;
  logic [QUEUE_DEPTH-1:0][WAIT_W-1:0] wait_nxt;
  logic [QUEUE_DEPTH-1:0][PRIO_W-1:0] prio_r;  // priority of the request in the slot
  logic [QUEUE_DEPTH-1:0][PRIO_W-1:0] prio_nxt;
  logic [QUEUE_DEPTH-1:0] urgent_r;
  logic [QUEUE_DEPTH-1:0] urgent_nxt;
  hs_pkg::miss_req_t [QUEUE_DEPTH-1:0] entry_r;
  hs_pkg::miss_req_t [QUEUE_DEPTH-1:0] entry_nxt;

  logic [QUEUE_DEPTH-1:0] enqueue;

  // FREE SLOT
  always_comb begin
    enqueue = '0;
    for (int s = QUEUE_DEPTH - 1; s >= 0; s--) begin
      if (!valid_r[s]) enqueue = QUEUE_DEPTH'(1) << s;
    end
    if (!i_miss_valid) enqueue = '0;
  end

  // QUEUE UPDATE
  always_comb begin
    valid_nxt = (valid_r & ~i_dequeue) | enqueue;
    older_nxt = older_r;
    entry_nxt = entry_r;
    for (int s = 0; s < QUEUE_DEPTH; s++) begin
      if (wait_r[s] != WAIT_MAX) wait_nxt[s] = wait_r[s] + WAIT_W'(1);
      else wait_nxt[s] = wait_r[s];
      if (enqueue[s]) begin
        older_nxt[s] = valid_r;
        wait_nxt[s]  = '0;
        entry_nxt[s] = i_miss;
      end
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        if (enqueue[j]) older_nxt[s][j] = 1'b0;
      end
    end
  end

  // AGE RANK
  // Each slot keeps its place in age order as a one-hot register, so the
  // nomination reads it without counting. A request moves up one place when
  // an older one leaves, and a new one goes behind every request that stays.
  // The dequeue is registered and the move applied a cycle later, because
  // the dequeue is the last signal of the resolution and must stay short.
  logic [QUEUE_DEPTH-1:0] dequeue_r;  // slot granted at the last edge
  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] rank;  // [s][k]: k older requests queued
  logic [QUEUE_DEPTH:0] occupancy;  // one-hot count of queued requests

  always_comb begin
    occupancy = (QUEUE_DEPTH + 1)'(1);
    for (int s = 0; s < QUEUE_DEPTH; s++) begin
      if (valid_r[s]) occupancy = occupancy << 1;
    end
    for (int s = 0; s < QUEUE_DEPTH; s++) begin
      if (!valid_r[s]) rank[s] = '0;
      else if (|(dequeue_r & older_r[s])) rank[s] = rank_r[s] >> 1;
      else rank[s] = rank_r[s];
      if (enqueue[s]) rank_nxt[s] = occupancy[QUEUE_DEPTH-1:0];
      else rank_nxt[s] = rank[s];
    end
  end

  // SLOT PRIORITY
  // The weight doubles each time the wait sets a new high bit, so in the log
  // domain it is the class exponent plus the bit length of the wait. A
  // request that has waited URGENT_WAIT cycles takes the top priority, which
  // no class weight reaches, so urgent requests go first and oldest first.
  // It is computed for the next wait of every slot and registered, which
  // leaves only a select and a compare between the registers and the ranking.
  always_comb begin
    for (int s = 0; s < QUEUE_DEPTH; s++) begin
      if (entry_nxt[s].prefetch) prio_nxt[s] = EXP_PREFETCH;
      else if (INSTRUCTION) prio_nxt[s] = EXP_INSTRUCTION;
      else prio_nxt[s] = EXP_DATA;
      prio_nxt[s]   = prio_nxt[s] + bit_length(wait_nxt[s]);
      urgent_nxt[s] = wait_nxt[s] >= WAIT_W'(URGENT_WAIT);
      if (urgent_nxt[s]) prio_nxt[s] = PRIO_URGENT;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      older_r  <= '0;
      rank_r    <= '0;
      dequeue_r <= '0;
      wait_r   <= '0;
      prio_r   <= '0;
      urgent_r <= '0;
    end else begin
      valid_r  <= valid_nxt;
      older_r  <= older_nxt;
      rank_r    <= rank_nxt;
      dequeue_r <= i_dequeue;
      wait_r   <= wait_nxt;
      prio_r   <= prio_nxt;
      urgent_r <= urgent_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    entry_r <= entry_nxt;
  end

  // QUEUED PAYLOADS
  assign o_entry = entry_r;

  // URGENT REQUESTS
  // Waits grow with age, so the oldest request is urgent whenever any is.
  // Taking it from the OR keeps the age rank off the nomination's valid.
  logic oldest_urgent;

  always_comb begin
    o_urgent_bank = '0;
    for (int s = 0; s < QUEUE_DEPTH; s++) begin
      if (valid_r[s] && urgent_r[s]) o_urgent_bank[entry_r[s].vpn[BANK_W-1:0]] = 1'b1;
    end
    oldest_urgent = |(valid_r & urgent_r);
  end

  // NOMINATION
  // Every field of a nominee is a one-hot select of slot registers by the
  // age rank.
  logic [NOMINEES-1:0][QUEUE_DEPTH-1:0] nominee_at;
  logic [NOMINEES-1:0]                  nominee_valid_nxt;
  logic [NOMINEES-1:0][     SLOT_W-1:0] nominee_slot_nxt;
  logic [NOMINEES-1:0][     BANK_W-1:0] nominee_bank_nxt;
  logic [NOMINEES-1:0][     WAIT_W-1:0] nominee_wait;
  logic [NOMINEES-1:0][     PRIO_W-1:0] nominee_prio;
  logic [NOMINEES-1:0]                  nominee_urgent;

  always_comb begin
    for (int n = 0; n < NOMINEES; n++) begin
      nominee_slot_nxt[n] = '0;
      nominee_bank_nxt[n] = '0;
      nominee_wait[n]     = '0;
      nominee_prio[n]     = '0;
      nominee_urgent[n]   = 1'b0;
      for (int s = 0; s < QUEUE_DEPTH; s++) begin
        nominee_at[n][s] = rank[s][n];
        if (rank[s][n]) begin
          nominee_slot_nxt[n] = nominee_slot_nxt[n] | SLOT_W'(s);
          nominee_bank_nxt[n] = nominee_bank_nxt[n] | entry_r[s].vpn[BANK_W-1:0];
          nominee_wait[n]     = nominee_wait[n] | wait_r[s];
          nominee_prio[n]     = nominee_prio[n] | prio_r[s];
          nominee_urgent[n]   = nominee_urgent[n] | urgent_r[s];
        end
      end
      nominee_valid_nxt[n] = |nominee_at[n];
    end

    // An urgent oldest request is nominated alone, because a younger
    // nominee could otherwise take the port at another bank every cycle.
    if (oldest_urgent) begin
      nominee_valid_nxt[NOMINEES-1:1] = '0;
      nominee_at[NOMINEES-1:1] = '0;
    end

    for (int n = 0; n < NOMINEES; n++) begin
      o_nominee_key_nxt[n] = {nominee_prio[n], nominee_wait[n], i_tie};
    end
  end

  // NOMINEE RANKING
  // The two nominees are ranked here, the older winning a tie.
  logic [NOMINEES-1:0][NOMINEES-1:0] nominee_over_nxt;

  always_comb begin
    for (int n = 0; n < NOMINEES; n++) begin
      for (int m = 0; m < NOMINEES; m++) begin
        nominee_over_nxt[n][m] = o_nominee_key_nxt[n] > o_nominee_key_nxt[m]
          || (o_nominee_key_nxt[n] == o_nominee_key_nxt[m] && n < m);
      end
    end
  end

  always_comb begin
    o_bank_request = '0;
    for (int n = 0; n < NOMINEES; n++) begin
      if (nominee_valid_nxt[n]) o_bank_request[nominee_bank_nxt[n]] = 1'b1;
    end
  end

  // NOMINEE REGISTERS
  logic [NOMINEES-1:0][QUEUE_DEPTH-1:0] nominee_at_r;  // slot of each nominee, one-hot

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_nominee_valid <= '0;
      nominee_at_r    <= '0;
    end else begin
      o_nominee_valid <= nominee_valid_nxt;
      nominee_at_r    <= nominee_at;
    end
  end

  // NOMINEES GRANTED AT THE LAST EDGE
  // A nominee granted in the cycle it was chosen is still named by the
  // nomination registers in the next. The mark is taken from the registered
  // dequeue after the edge, because the dequeue ends the resolution late in
  // the cycle and the ranking has time to spare.
  always_comb begin
    for (int n = 0; n < NOMINEES; n++) begin
      o_nominee_taken[n] = |(nominee_at_r[n] & dequeue_r);
    end
  end

  always_ff @(posedge i_clk) begin
    o_nominee_slot <= nominee_slot_nxt;
    o_nominee_bank <= nominee_bank_nxt;
  end

  // BANK DECODE
  // The bank of each nominee is decoded here, a cycle ahead of the ranking,
  // together with the nominee that would beat it at that bank. Only the
  // grant of this cycle is left for the ranking to apply. Two copies of the
  // decode are kept because each bit drives the compares of every port pair.
  // The copy is marked keep, since synthesis would otherwise join equal registers.
  logic [NOMINEES-1:0][NUM_BANKS-1:0]                to_bank_nxt;
  logic [NOMINEES-1:0][ NOMINEES-1:0][NUM_BANKS-1:0] rival_nxt;

  always_comb begin
    for (int n = 0; n < NOMINEES; n++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        to_bank_nxt[n][b] = nominee_valid_nxt[n] && nominee_bank_nxt[n] == BANK_W'(b);
      end
    end
    for (int n = 0; n < NOMINEES; n++) begin
      for (int m = 0; m < NOMINEES; m++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          rival_nxt[n][m][b] = m != n && to_bank_nxt[m][b] && !nominee_over_nxt[n][m];
        end
      end
    end
  end

  (* keep *) logic [NOMINEES-1:0][NUM_BANKS-1:0] to_bank_copy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_nominee_to_bank <= '0;
      to_bank_copy_r    <= '0;
      o_nominee_rival   <= '0;
    end else begin
      o_nominee_to_bank <= to_bank_nxt;
      to_bank_copy_r    <= to_bank_nxt;
      o_nominee_rival   <= rival_nxt;
    end
  end

  assign o_nominee_to_bank_copy = to_bank_copy_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned SETTLE = 2;  // cycles from a nomination to the ranked lists

  initial begin
    assert (QUEUE_DEPTH == (1 << SLOT_W))
    else $fatal(1, "QUEUE_DEPTH must be a power of two");
    assert (NUM_BANKS == (1 << BANK_W) && NUM_BANKS >= 2)
    else $fatal(1, "NUM_BANKS must be a power of two of at least two");
    assert (2 + WAIT_W < PRIO_URGENT)
    else $fatal(1, "priority does not fit its width");
    assert (URGENT_WAIT + SETTLE < WAIT_MAX)
    else $fatal(1, "requests must turn urgent before their wait saturates");
  end

  // Credits keep the queue from overflowing
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_miss_valid |-> !(&valid_r));

  a_dequeue_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_dequeue));

  a_dequeue_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_dequeue & ~valid_r) == '0);

  // A request that has been urgent for SETTLE cycles is passed by no younger
  // request of its port
  for (genvar s = 0; s < QUEUE_DEPTH; s++) begin : g_assert_slot
    a_urgent_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[s] && wait_r[s] >= WAIT_W'(URGENT_WAIT + SETTLE) |-> (i_dequeue & ~older_r[s]) == '0
        || i_dequeue == QUEUE_DEPTH'(1) << s);
  end

  a_taken_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_nominee_taken & ~o_nominee_valid) == '0);

  a_to_bank_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_nominee_to_bank_copy == o_nominee_to_bank);

  a_oldest_urgent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) oldest_urgent == nominee_urgent[0]);

  // The rank registers count the older queued requests, and the slot
  // priorities follow the waits.
  logic [QUEUE_DEPTH-1:0][QUEUE_DEPTH-1:0] rank_counted;
  logic [QUEUE_DEPTH-1:0][     PRIO_W-1:0] prio_counted;

  always_comb begin
    for (int s = 0; s < QUEUE_DEPTH; s++) begin
      rank_counted[s] = valid_r[s] ? QUEUE_DEPTH'(1) : '0;
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        if (valid_r[j] && older_r[s][j]) rank_counted[s] = rank_counted[s] << 1;
      end
      if (entry_r[s].prefetch) prio_counted[s] = EXP_PREFETCH;
      else if (INSTRUCTION) prio_counted[s] = EXP_INSTRUCTION;
      else prio_counted[s] = EXP_DATA;
      prio_counted[s] = prio_counted[s] + bit_length(wait_r[s]);
      if (wait_r[s] >= WAIT_W'(URGENT_WAIT)) prio_counted[s] = PRIO_URGENT;
    end
  end

  a_rank_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rank == rank_counted);

  for (genvar s = 0; s < QUEUE_DEPTH; s++) begin : g_assert_priority
    a_slot_priority :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[s] |-> prio_r[s] == prio_counted[s] && urgent_r[s] == (wait_r[s] >= WAIT_W'(URGENT_WAIT)));
  end

  a_nominee_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_nominee_valid[1] |-> o_nominee_valid[0] && o_nominee_slot[1] != o_nominee_slot[0]);
`endif

endmodule
