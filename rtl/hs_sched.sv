// Request scheduler: per-port miss queues matched to the L2 banks by a pipelined Candidate-Conflict Arbiter.
module hs_sched #(
    parameter  int unsigned NUM_PORTS   = hs_pkg::NUM_PORTS,
    parameter  int unsigned NUM_BANKS   = hs_pkg::NUM_BANKS,
    parameter  int unsigned QUEUE_DEPTH = hs_pkg::PORT_QUEUE_DEPTH,
    localparam int unsigned BANK_W      = $clog2(NUM_BANKS),
    localparam int unsigned SLOT_W      = $clog2(QUEUE_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // L1 MISS PORTS
    input  logic              [NUM_PORTS-1:0] i_miss_valid,
    input  hs_pkg::miss_req_t [NUM_PORTS-1:0] i_miss,
    output logic              [NUM_PORTS-1:0] o_miss_credit,

    // BANK SLOTS
    input  logic              [NUM_BANKS-1:0] i_slot_open_next,
    output logic              [NUM_BANKS-1:0] o_lookup_valid,
    output hs_pkg::bank_req_t [NUM_BANKS-1:0] o_lookup,

    // WALK ANSWERS
    input  logic                              i_walk_ans_valid,
    output logic                              o_walk_ans_ready,
    input  hs_pkg::walk_ans_t                 i_walk_ans,
    output logic              [NUM_BANKS-1:0] o_fill_valid,
    output hs_pkg::walk_ans_t                 o_fill
);

  localparam int unsigned PORT_W = hs_pkg::PORT_W;
  localparam int unsigned NOMINEES = 2;
  localparam int unsigned URGENT_WAIT = 16;
  localparam int unsigned WAIT_W = 7;  // sized for the 64-cycle grant target, so waits saturate at 127
  localparam int unsigned PRIO_W = 4;
  localparam int unsigned KEY_W = PRIO_W + WAIT_W + PORT_W;
  localparam int unsigned COUNT_W = $clog2(NUM_PORTS + 1);

  // PORT ROTATION
  // Ties in priority and wait go to the port nearest after a pointer that
  // moves one port every cycle. Each port's tie value is a register that
  // passes to the next port, so the key compares start at registers.
  logic [NUM_PORTS-1:0][PORT_W-1:0] tie_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!i_rst_n) tie_r[p] <= ~PORT_W'(p);
      else tie_r[p] <= tie_r[(p+NUM_PORTS-1)%NUM_PORTS];
    end
  end

  // PORT QUEUES AND NOMINATION
  logic [NUM_PORTS-1:0][QUEUE_DEPTH-1:0] dequeue;
  hs_pkg::miss_req_t [NUM_PORTS-1:0][QUEUE_DEPTH-1:0] queue_entry;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] bank_request;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] port_urgent_bank;
  logic [NUM_PORTS-1:0][NOMINEES-1:0] nominee_valid;
  logic [NUM_PORTS-1:0][NOMINEES-1:0] nominee_taken;
  logic [NUM_PORTS-1:0][NOMINEES-1:0][SLOT_W-1:0] nominee_slot;
  logic [NUM_PORTS-1:0][NOMINEES-1:0][BANK_W-1:0] nominee_bank;
  logic [NUM_PORTS-1:0][NOMINEES-1:0][NUM_BANKS-1:0] nominee_to_bank;
  logic [NUM_PORTS-1:0][NOMINEES-1:0][NUM_BANKS-1:0] nominee_to_bank_copy;
  logic [NUM_PORTS-1:0][NOMINEES-1:0][NOMINEES-1:0][NUM_BANKS-1:0] nominee_rival;
  logic [NUM_PORTS-1:0][NOMINEES-1:0][KEY_W-1:0] nominee_key_nxt;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_queue
    hs_sched_queue #(
        .NUM_BANKS  (NUM_BANKS),
        .QUEUE_DEPTH(QUEUE_DEPTH),
        .NOMINEES   (NOMINEES),
        .PRIO_W     (PRIO_W),
        .WAIT_W     (WAIT_W),
        .URGENT_WAIT(URGENT_WAIT),
        .INSTRUCTION(port % 2 == 1)
    ) u_queue (
        .i_clk                 (i_clk),
        .i_rst_n               (i_rst_n),
        .i_miss_valid          (i_miss_valid[port]),
        .i_miss                (i_miss[port]),
        .i_tie                 (tie_r[port]),
        .i_dequeue             (dequeue[port]),
        .o_entry               (queue_entry[port]),
        .o_bank_request        (bank_request[port]),
        .o_urgent_bank         (port_urgent_bank[port]),
        .o_nominee_valid       (nominee_valid[port]),
        .o_nominee_taken       (nominee_taken[port]),
        .o_nominee_slot        (nominee_slot[port]),
        .o_nominee_bank        (nominee_bank[port]),
        .o_nominee_to_bank     (nominee_to_bank[port]),
        .o_nominee_to_bank_copy(nominee_to_bank_copy[port]),
        .o_nominee_rival       (nominee_rival[port]),
        .o_nominee_key_nxt     (nominee_key_nxt[port])
    );
  end

  // CANDIDATE COUNTS
  logic [NUM_BANKS-1:0][COUNT_W-1:0] bank_count_nxt;
  logic [NUM_BANKS-1:0][COUNT_W-1:0] bank_count_r;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_count_nxt[b] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        bank_count_nxt[b] = bank_count_nxt[b] + COUNT_W'(bank_request[p][b]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) bank_count_r <= '0;
    else bank_count_r <= bank_count_nxt;
  end

  // URGENT REQUESTS BY BANK
  logic [NUM_BANKS-1:0] urgent_bank;

  always_comb begin
    urgent_bank = '0;
    for (int p = 0; p < NUM_PORTS; p++) urgent_bank = urgent_bank | port_urgent_bank[p];
  end

  // BANK ORDER AND SHORT LISTS
  logic [NUM_PORTS-1:0]                               grant_valid;
  logic [NUM_PORTS-1:0][   SLOT_W-1:0]                grant_slot;
  logic [NUM_BANKS-1:0][   BANK_W-1:0]                position_bank;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0]                list_valid;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0][NUM_PORTS-1:0] list_port;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0][ NOMINEES-1:0] list_nominee;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0][NUM_PORTS-1:0] bank_list_port;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0][   SLOT_W-1:0] bank_list_slot;
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0][   SLOT_W-1:0] candidate_slot;

  hs_sched_rank #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_BANKS  (NUM_BANKS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .NOMINEES   (NOMINEES),
      .KEY_W      (KEY_W)
  ) u_rank (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_nominee_taken       (nominee_taken),
      .i_nominee_slot        (nominee_slot),
      .i_nominee_to_bank     (nominee_to_bank),
      .i_nominee_to_bank_copy(nominee_to_bank_copy),
      .i_nominee_rival       (nominee_rival),
      .i_nominee_key_nxt     (nominee_key_nxt),
      .i_bank_count          (bank_count_r),
      .o_position_bank       (position_bank),
      .o_list_valid          (list_valid),
      .o_list_port           (list_port),
      .o_list_nominee        (list_nominee),
      .o_bank_list_port      (bank_list_port),
      .o_bank_list_slot      (bank_list_slot),
      .o_candidate_slot      (candidate_slot)
  );

  // RESOLUTION AND BANK SLOTS
  hs_sched_resolve #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_BANKS  (NUM_BANKS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .NOMINEES   (NOMINEES)
  ) u_resolve (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_position_bank (position_bank),
      .i_list_valid    (list_valid),
      .i_list_port     (list_port),
      .i_list_nominee  (list_nominee),
      .i_nominee_slot  (nominee_slot),
      .i_bank_list_port(bank_list_port),
      .i_bank_list_slot(bank_list_slot),
      .i_candidate_slot(candidate_slot),
      .i_slot_open_next(i_slot_open_next),
      .i_urgent_bank   (urgent_bank),
      .i_walk_ans_valid(i_walk_ans_valid),
      .o_walk_ans_ready(o_walk_ans_ready),
      .i_walk_ans      (i_walk_ans),
      .o_dequeue       (dequeue),
      .i_queue_entry   (queue_entry),
      .o_grant_valid   (grant_valid),
      .o_grant_slot    (grant_slot),
      .o_lookup_valid  (o_lookup_valid),
      .o_lookup        (o_lookup),
      .o_fill_valid    (o_fill_valid),
      .o_fill          (o_fill)
  );

  // CREDITS
  // A credit returns in the cycle its request reaches the bank input.
  assign o_miss_credit = grant_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (NUM_PORTS <= hs_pkg::MAX_PORTS && NUM_PORTS >= 2)
    else $fatal(1, "port fields are sized for MAX_PORTS");
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_assert_bank
    a_lookup_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lookup_valid[b] |-> o_lookup[b].miss.vpn[BANK_W-1:0] == BANK_W'(b));

    a_lookup_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lookup_valid[b] |-> |(o_miss_credit & (NUM_PORTS'(1) << o_lookup[b].port)));
  end

  a_fill_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    |o_fill_valid |-> o_fill_valid[o_fill.tag.vpn[BANK_W-1:0]]);

  // A fill that can be cached writes in the slot after it
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_assert_fill_slot
    a_fill_write_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fill_valid[b] && o_fill.result.fault == hs_pkg::FAULT_NONE |=> !o_lookup_valid[b]
        && !o_fill_valid[b]);
  end

  // Tie values are distinct, so keys of different ports never compare equal
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_assert_tie
    for (genvar q = p + 1; q < NUM_PORTS; q++) begin : g_other
      a_tie_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) tie_r[p] != tie_r[q]);
    end
  end

  // A nomination is marked taken exactly when it was granted at the last edge
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_assert_taken
    for (genvar n = 0; n < NOMINEES; n++) begin : g_nominee
      a_taken_grant :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        nominee_valid[p][n] |-> nominee_taken[p][n] == (grant_valid[p]
          && grant_slot[p] == nominee_slot[p][n]));

      a_to_bank_decode :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        nominee_to_bank[p][n] == (nominee_valid[p][n] ? NUM_BANKS'(1) << nominee_bank[p][n] : '0));
    end
  end

  // URGENT RULE
  // A port's oldest request is ranked SETTLE cycles after it turned urgent
  // or became the oldest, because its key is compared a cycle ahead of the
  // ranking and the lists are registered. The oldest request is nominee 0,
  // and it left in the last two cycles when that nominee was marked taken.
  localparam int unsigned SETTLE = 2;
  localparam int unsigned RANKED_WAIT = URGENT_WAIT + SETTLE;

  logic [NUM_PORTS-1:0] head_taken_q;  // the oldest request was granted two cycles ago
  logic [NUM_PORTS-1:0][WAIT_W-1:0] head_wait;
  logic [NUM_PORTS-1:0] ranked;
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] ranked_at;
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] granted_at;
  logic [NUM_PORTS-1:0] named;  // waiters of the walk answer placed now
  logic [NUM_BANKS-1:0] granted_head;
  logic [NUM_BANKS-1:0][WAIT_W-1:0] granted_wait;
  logic [NUM_BANKS-1:0] unnamed_waits;
  logic [NUM_BANKS-1:0][WAIT_W-1:0] unnamed_wait_max;
  logic [NUM_BANKS-1:0] slot_open_q;
  logic [NUM_BANKS-1:0] usable;
  logic [NUM_BANKS-1:0] excused;
  logic [NUM_BANKS-1:0][1:0] passed_r;  // usable slots passed without a lookup

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) head_taken_q[p] <= i_rst_n && nominee_taken[p][0];
    slot_open_q <= i_rst_n ? i_slot_open_next : '0;
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      head_wait[p] = nominee_key_nxt[p][0][PORT_W+:WAIT_W];
      ranked[p] = head_wait[p] >= WAIT_W'(RANKED_WAIT) && !nominee_taken[p][0] && !head_taken_q[p];
      named[p] = o_walk_ans_ready && i_walk_ans.waiters.valid[p];
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      granted_head[b]     = 1'b0;
      granted_wait[b]     = '0;
      unnamed_waits[b]    = 1'b0;
      unnamed_wait_max[b] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        ranked_at[b][p]  = ranked[p] && nominee_bank[p][0] == BANK_W'(b);
        granted_at[b][p] = 1'b0;
        for (int s = 0; s < QUEUE_DEPTH; s++) begin
          if (dequeue[p][s] && queue_entry[p][s].vpn[BANK_W-1:0] == BANK_W'(b))
            granted_at[b][p] = 1'b1;
        end
        if (granted_at[b][p] && ranked_at[b][p] && dequeue[p] == QUEUE_DEPTH'(1) << nominee_slot[p][0]) begin
          granted_head[b] = 1'b1;
          granted_wait[b] = head_wait[p];
        end
        if (ranked_at[b][p] && !named[p]) begin
          unnamed_waits[b] = 1'b1;
          if (head_wait[p] > unnamed_wait_max[b]) unnamed_wait_max[b] = head_wait[p];
        end
      end
      usable[b] = slot_open_q[b] && !(o_fill_valid[b] && o_fill.result.fault == hs_pkg::FAULT_NONE);
      excused[b] = o_walk_ans_ready && i_walk_ans.tag.vpn[BANK_W-1:0] != BANK_W'(b) && |(ranked_at[b] & named);
    end
  end

  // The count of usable slots starts with the first one in which a ranked
  // request waits for the bank. A lookup granted to the bank, and a walk
  // answer placed on another bank that names the port of a ranked request,
  // start it again, since an answer's waiters sit out that cycle's matching.
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!i_rst_n || !(|ranked_at[b]) || |granted_at[b] || excused[b]) passed_r[b] <= '0;
      else if (usable[b] && passed_r[b] != '1) passed_r[b] <= passed_r[b] + 2'd1;
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_assert_urgent
    // a bank with ranked requests takes a lookup by its second usable slot
    a_ranked_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |ranked_at[b] && usable[b] && passed_r[b] != '0 && !excused[b] |-> |granted_at[b]);

    // and it takes the ranked request that has waited longest, among those
    // whose port the placed answer does not name
    a_ranked_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |granted_at[b] && unnamed_waits[b] |-> granted_head[b] && granted_wait[b] >= unnamed_wait_max[b]);
  end
`endif

endmodule
