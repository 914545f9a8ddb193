// Miss tracker: coalesces L2 misses by page and context and hands each one to a walk.
module hs_miss_tracker
  import hs_pkg::VPN_W, hs_pkg::PORT_W, hs_pkg::MSHR_W, hs_pkg::EPOCH_W, hs_pkg::TRACKER_W;
  import hs_pkg::MAX_PORTS, hs_pkg::ANSWER_AGE_W, hs_pkg::ANSWER_AGE_LIMIT, hs_pkg::ctx_t, hs_pkg::bank_req_t, hs_pkg::waiters_t;
  import hs_pkg::walk_req_t, hs_pkg::walk_done_t, hs_pkg::walk_ans_t, hs_pkg::walk_result_t;
  import hs_pkg::fill_report_t, hs_pkg::entry_tag_t, hs_pkg::ctx_normalize, hs_pkg::ctx_tag;
  import hs_pkg::inv_t;
#(
    parameter int unsigned NUM_BANKS     = hs_pkg::NUM_BANKS,
    parameter int unsigned ENTRIES       = hs_pkg::TRACKER_ENTRIES,
    parameter int unsigned PENDING_DEPTH = hs_pkg::PENDING_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // BANK MISSES
    input  logic      [NUM_BANKS-1:0] i_miss_valid,
    output logic      [NUM_BANKS-1:0] o_miss_ready,
    input  bank_req_t [NUM_BANKS-1:0] i_miss,

    // WALKER POOL
    output logic       o_walk_req_valid,
    input  logic       i_walk_req_ready,
    output walk_req_t  o_walk_req,
    input  logic       i_walk_done_valid,
    input  walk_done_t i_walk_done,

    // SCHEDULER AND FILL REPORTS
    output logic                         o_walk_ans_valid,
    input  logic                         i_walk_ans_ready,
    output walk_ans_t                    o_walk_ans,
    input  logic         [NUM_BANKS-1:0] i_fill_report_valid,
    input  fill_report_t [NUM_BANKS-1:0] i_fill_report,

    // BROADCASTS
    input logic i_inv_valid,
    input inv_t i_inv
);

  localparam int unsigned COUNT_W = $clog2(PENDING_DEPTH + 1);
  localparam int unsigned INDEX_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam int unsigned BANK_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;

  typedef enum logic [2:0] {
    ENTRY_FREE    = 3'd0,
    ENTRY_QUEUED  = 3'd1,  // waiting for a walk context
    ENTRY_REQUEST = 3'd2,  // in the walk request register
    ENTRY_WALKING = 3'd3,
    ENTRY_DONE    = 3'd4,  // walk result stored, answer not yet offered
    ENTRY_OFFERED = 3'd5,  // in the answer register
    ENTRY_FILLING = 3'd6   // answer taken, waiting for the fill report, late waiters may join
  } entry_state_e;

  typedef struct packed {
    logic [VPN_W-1:0] vpn;
    ctx_t             ctx;
  } key_t;

  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [MSHR_W-1:0] mshr;
    key_t              key;
  } tracked_miss_t;

  typedef struct packed {walk_result_t result;} stored_result_t;

  localparam logic [ANSWER_AGE_W-1:0] AGE_LIMIT = ANSWER_AGE_W'(ANSWER_AGE_LIMIT);

  localparam int unsigned MISS_BITS = $bits(tracked_miss_t);
  localparam int unsigned RESULT_BITS = $bits(stored_result_t);

  // HELPERS
  function automatic logic [ENTRIES-1:0] entry_onehot(logic [TRACKER_W-1:0] index);
    logic [ENTRIES-1:0] result;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      result[entry] = (index == TRACKER_W'(entry));
    end
    return result;
  endfunction

  // The home bank of a page, one-hot, in a field sized for the full-scale count.
  function automatic logic [hs_pkg::NUM_BANKS-1:0] bank_onehot(logic [BANK_W-1:0] low_vpn);
    logic [hs_pkg::NUM_BANKS-1:0] result;
    result = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      result[bank] = (NUM_BANKS == 1) || (low_vpn == BANK_W'(bank));
    end
    return result;
  endfunction

  function automatic logic [MAX_PORTS-1:0] port_onehot(logic [PORT_W-1:0] port);
    logic [MAX_PORTS-1:0] result;
    for (int index = 0; index < MAX_PORTS; index++) begin
      result[index] = (port == PORT_W'(index));
    end
    return result;
  endfunction

  // ENTRY STATE
  entry_state_e  [  ENTRIES-1:0] state_r;
  entry_state_e  [  ENTRIES-1:0] state_nxt;
  key_t          [  ENTRIES-1:0] key_r;
  waiters_t      [  ENTRIES-1:0] waiters_r;
  waiters_t      [  ENTRIES-1:0] waiters_nxt;

  logic          [  ENTRIES-1:0] free;
  logic          [  ENTRIES-1:0] queued;
  logic          [  ENTRIES-1:0] done;
  logic          [  ENTRIES-1:0] requesting;
  logic          [  ENTRIES-1:0] filling;
  logic          [  ENTRIES-1:0] offered;
  logic          [  ENTRIES-1:0] open_r;  // open to joins, registered for the join path
  logic          [  ENTRIES-1:0] open_nxt;
  logic          [  ENTRIES-1:0] taken_r;  // filling, registered for the join path
  logic          [  ENTRIES-1:0] taken_nxt;
  logic [ENTRIES-1:0][MAX_PORTS-1:0] late_r;  // waiters that joined after the answer was taken
  logic [ENTRIES-1:0][MAX_PORTS-1:0] late_nxt;

  // BANK INTAKE
  logic          [NUM_BANKS-1:0] bank_grant;
  logic                          intake_open;
  tracked_miss_t                 intake_miss;
  logic                          compare_valid_r;
  tracked_miss_t                 compare_miss_r;
  logic                          new_valid_r;
  tracked_miss_t                 new_miss_r;
  logic          [  COUNT_W-1:0] pending_count;

  // PENDING HEAD
  logic                          retry_valid;
  tracked_miss_t                 retry_miss;
  logic          [MISS_BITS-1:0] retry_bits;
  logic                          retry_pop;
  logic                          next_valid;
  tracked_miss_t                 next_miss;
  logic          [MISS_BITS-1:0] next_bits;
  logic                          retry_load;
  logic                          pending_empty;
  logic [PENDING_DEPTH-1:0]      pending_join;  // stored words that join the last allocated entry
  logic                          pending_join_next;
  logic [PENDING_DEPTH-1:0]      next_from;
  logic [PENDING_DEPTH-1:0]                stored_valid;
  logic [PENDING_DEPTH-1:0][MISS_BITS-1:0] stored_bits;

  // COMPARE AND DECIDE
  typedef struct packed {
    logic [ENTRIES-1:0] new_join;
    logic [ENTRIES-1:0] retry_join;
    logic               retry_alloc;
    logic               retry_pop;
    logic               new_alloc;
    logic               new_push;
  } decision_t;

  decision_t decision;
  decision_t [1:0] decide_case;  // by whether the offered answer is taken now
  logic [ENTRIES-1:0] compare_hit;
  logic [ENTRIES-1:0] next_hit;
  logic compare_same;
  logic next_same;
  logic retry_same;
  logic [ENTRIES-1:0] new_match_r;
  logic [ENTRIES-1:0] new_match_nxt;
  logic [ENTRIES-1:0] retry_match_r;
  logic [ENTRIES-1:0] retry_match_nxt;
  logic [ENTRIES-1:0] new_match;
  logic [ENTRIES-1:0] retry_match;
  logic [ENTRIES-1:0] new_join;
  logic [ENTRIES-1:0] retry_join;
  logic [ENTRIES-1:0] free_pick_r;  // the free entry to allocate next
  logic [ENTRIES-1:0] free_pick_nxt;
  logic [ENTRIES-1:0] free_behind;
  logic alloc_any;
  logic retry_alloc;
  logic new_alloc;
  logic new_push;
  logic [ENTRIES-1:0] alloc;
  tracked_miss_t alloc_miss;

  // WALK REQUEST
  logic [ENTRIES-1:0] walk_pick_r;  // the oldest queued entry, chosen a cycle ahead
  logic walk_req_load;
  logic walk_req_fire;
  logic walk_req_valid_r;
  logic [TRACKER_W-1:0] walk_req_entry_r;
  logic [ENTRIES-1:0] walk_req_onehot;
  logic [ENTRIES-1:0] walk_done_onehot;

  // ANSWER
  logic [ENTRIES-1:0] answer_pick;
  logic [INDEX_W-1:0] answer_pick_index;
  logic [TRACKER_W-1:0] answer_pick_entry;
  logic answer_pick_over;
  logic [ANSWER_AGE_W-1:0] answer_age_r;
  logic [EPOCH_W-1:0] answer_epoch_r;
  logic [ENTRIES-1:0][ANSWER_AGE_W-1:0] age_r;
  logic [ENTRIES-1:0][EPOCH_W-1:0] epoch_r;
  logic [ENTRIES-1:0] expired;  // done entries at the age limit
  logic [ENTRIES-1:0] offerable_r;  // done and under the age limit
  logic [ENTRIES-1:0] at_limit_r;
  logic [ENTRIES-1:0] snoop_cover;  // a covering broadcast reaches a held answer now
  logic answer_load;
  logic answer_fetch;  // answer_load before the age check, for the payload
  logic answer_take;
  logic answer_valid_r;
  logic [TRACKER_W-1:0] answer_entry_r;
  entry_tag_t answer_tag_r;
  logic [hs_pkg::NUM_BANKS-1:0] answer_bank_r;  // home bank of the answer, one-hot
  waiters_t answer_waiters_r;
  waiters_t answer_waiters_nxt;
  logic [ENTRIES-1:0] answer_onehot_r;  // the offered entry, one-hot
  logic [RESULT_BITS-1:0] result_write_bits;
  logic [RESULT_BITS-1:0] result_read_bits;
  stored_result_t result_write;
  stored_result_t result_read;

  // FILL REPORTS
  logic [ENTRIES-1:0] report_free;
  logic [ENTRIES-1:0] report_retry;
  logic [ENTRIES-1:0] freed;  // written and no late waiters
  logic [ENTRIES-1:0] late_keep;  // late waiters are left at the fill report

  // STATE VECTORS
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      free[entry] = (state_r[entry] == ENTRY_FREE);
      queued[entry] = (state_r[entry] == ENTRY_QUEUED);
      done[entry] = (state_r[entry] == ENTRY_DONE);
      requesting[entry] = (state_r[entry] == ENTRY_REQUEST);
      filling[entry] = (state_r[entry] == ENTRY_FILLING);
      offered[entry] = (state_r[entry] == ENTRY_OFFERED);
      open_nxt[entry] = (state_nxt[entry] != ENTRY_FREE) && (state_nxt[entry] != ENTRY_FILLING);
      taken_nxt[entry] = state_nxt[entry] == ENTRY_FILLING;
    end
  end

  // The join masks come from a register instead of the state decode, which
  // takes the entry state off the path from the key compare to the waiters.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r  <= '0;
      taken_r <= '0;
    end else begin
      open_r  <= open_nxt;
      taken_r <= taken_nxt;
    end
  end

  // BANK INTAKE
  // A miss is taken only when the pending FIFO has room for it and for the
  // two misses already registered, because each may still need a pending slot.
  assign intake_open = i_rst_n && ((pending_count + COUNT_W'(compare_valid_r) + COUNT_W'(new_valid_r)) <
                                   COUNT_W'(PENDING_DEPTH));

  hs_tracker_rr #(
      .WIDTH(NUM_BANKS)
  ) u_bank_rr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_request (i_miss_valid & {NUM_BANKS{intake_open}}),
      .i_fallback('0),
      .i_advance (1'b1),
      .o_grant   (bank_grant)
  );

  assign o_miss_ready = bank_grant;

  always_comb begin
    bank_req_t chosen;
    chosen = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (bank_grant[bank]) begin
        chosen = chosen | i_miss[bank];
      end
    end
    intake_miss.port    = chosen.port;
    intake_miss.mshr    = chosen.miss.mshr;
    intake_miss.key.vpn = chosen.miss.vpn;
    intake_miss.key.ctx = ctx_normalize(chosen.miss.ctx);
  end

  // Prefetch and refetch only steer the scheduler and the bank.
  logic unused_hints;
  always_comb begin
    unused_hints = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      unused_hints = unused_hints ^ i_miss[bank].miss.prefetch ^ i_miss[bank].miss.refetch;
    end
  end

  // The incoming miss is registered before the wide key compare, and the
  // compare result is registered before the decision.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      compare_valid_r <= 1'b0;
      new_valid_r     <= 1'b0;
    end else begin
      compare_valid_r <= |bank_grant;
      new_valid_r     <= compare_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (|bank_grant) begin
      compare_miss_r <= intake_miss;
    end
    if (compare_valid_r) begin
      new_miss_r <= compare_miss_r;
    end
  end

  // PENDING FIFO
  hs_tracker_pending #(
      .DEPTH(PENDING_DEPTH),
      .WIDTH(MISS_BITS)
  ) u_pending (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (new_push),
      .i_push_soon (new_valid_r),
      .i_push_data (new_miss_r),
      .o_head_valid(retry_valid),
      .o_head      (retry_bits),
      .o_next_valid(next_valid),
      .o_next      (next_bits),
      .o_next_from (next_from),
      .o_head_load (retry_load),
      .i_pop       (retry_pop),
      .o_count     (pending_count),
      .o_empty     (pending_empty),
      .o_word_valid(stored_valid),
      .o_words     (stored_bits),
      .i_join_words(pending_join),
      .i_join_next (pending_join_next)
  );

  assign retry_miss = tracked_miss_t'(retry_bits);
  assign next_miss  = tracked_miss_t'(next_bits);

  // KEY COMPARE
  // The miss behind the registered one and the word behind the pending head
  // are compared a cycle before their decision. An entry allocated on the same
  // edge gets its new key, so its bit is taken from a compare with the
  // allocated miss instead.
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      compare_hit[entry] = (key_r[entry] == compare_miss_r.key);
      next_hit[entry]    = (key_r[entry] == next_miss.key);
    end
  end

  assign compare_same = retry_alloc ? (compare_miss_r.key == retry_miss.key) :
                                      (compare_miss_r.key == new_miss_r.key);
  assign next_same    = retry_alloc ? (next_miss.key == retry_miss.key) : (next_miss.key == new_miss_r.key);
  assign retry_same = retry_alloc || (retry_miss.key == new_miss_r.key);

  assign new_match_nxt = (compare_hit & ~alloc) | (alloc & {ENTRIES{compare_same}});
  assign retry_match_nxt = retry_load ? ((next_hit & ~alloc) | (alloc & {ENTRIES{next_same}})) :
                                        ((retry_match_r & ~alloc) | (alloc & {ENTRIES{retry_same}}));

  always_ff @(posedge i_clk) begin
    new_match_r   <= new_match_nxt;
    retry_match_r <= retry_match_nxt;
  end

  assign new_match   = new_match_r & open_r;
  assign retry_match = retry_match_r & open_r;

  // JOIN, ALLOCATE OR WAIT
  // The pending head is older than the registered miss, so it has the first
  // claim on a free entry, and the registered miss queues behind it whenever
  // the FIFO holds a word that has not joined an entry. A registered miss of
  // the head's page joins the entry that the head allocates.
  //
  // A taken answer keeps its entry open to the registered miss while the
  // pending FIFO is empty, so a miss taken just before the scheduler took the
  // answer is offered the stored result again. While a miss waits in the
  // FIFO, a taken answer closes its entry at once, because late waiters could
  // otherwise keep every entry busy and the pending head would never get one.
  // Both outcomes of the scheduler's ready are decided, and the ready only
  // selects one, which keeps it off the decision.
  logic               late_open;  // a taken answer still takes waiters
  logic [ENTRIES-1:0] new_late_match;
  logic               new_same_head;

  assign late_open      = pending_empty;
  assign new_late_match = new_match_r & taken_r & {ENTRIES{late_open}};
  assign new_same_head  = new_miss_r.key == retry_miss.key;

  for (genvar taken = 0; taken < 2; taken++) begin : g_decide
    logic [ENTRIES-1:0] new_hits;
    logic [ENTRIES-1:0] retry_hits;
    logic [ENTRIES-1:0] new_first;
    logic [ENTRIES-1:0] retry_first;
    logic               new_any;
    logic               retry_any;
    logic               retry_alloc_case;
    logic               new_with_head;

    // The lanes are masked by their valid before the select, because the
    // match registers hold unknown bits while a lane is empty.
    assign new_hits = {ENTRIES{new_valid_r}} &
        (((taken != 0) && !late_open) ? (new_match & ~answer_onehot_r) : (new_match | new_late_match));
    assign retry_hits = {ENTRIES{retry_valid}} &
        ((taken != 0) ? (retry_match & ~answer_onehot_r) : retry_match);

    hs_first_one #(
        .WIDTH(ENTRIES)
    ) u_new_first (
        .i_bits (new_hits),
        .o_first(new_first),
        .o_any  (new_any)
    );

    hs_first_one #(
        .WIDTH(ENTRIES)
    ) u_retry_first (
        .i_bits (retry_hits),
        .o_first(retry_first),
        .o_any  (retry_any)
    );

    assign retry_alloc_case = retry_valid && !retry_any && (|free);
    assign new_with_head    = new_valid_r && !new_any && retry_alloc_case && new_same_head;

    always_comb begin
      decide_case[taken].new_join = new_with_head ? free_pick_r : new_first;
      decide_case[taken].retry_join = retry_first;
      decide_case[taken].retry_alloc = retry_alloc_case;
      decide_case[taken].retry_pop = retry_valid && (retry_any || (|free));
      decide_case[taken].new_alloc = new_valid_r && !new_any && !retry_valid && !next_valid &&
          (stored_valid == '0) && (|free);
      decide_case[taken].new_push = new_valid_r && !new_any && !new_with_head &&
          !decide_case[taken].new_alloc;
    end
  end

  assign decision    = answer_take ? decide_case[1] : decide_case[0];
  assign new_join    = decision.new_join;
  assign retry_join  = decision.retry_join;
  assign retry_alloc = decision.retry_alloc;
  assign retry_pop   = decision.retry_pop;
  assign new_alloc   = decision.new_alloc;
  assign new_push    = decision.new_push;
  assign alloc_any   = retry_alloc || new_alloc;
  assign alloc       = alloc_any ? free_pick_r : '0;

  // FREE PICK
  // The entry to allocate is chosen a cycle ahead. An entry freed now is
  // picked only when no other entry is free.
  assign free_behind = free & ~free_pick_r;
  assign freed       = report_free & ~late_keep;

  logic [ENTRIES-1:0] free_behind_first;
  logic [ENTRIES-1:0] report_free_first;
  logic               free_behind_any;
  logic               report_free_any;

  hs_first_one #(
      .WIDTH(ENTRIES)
  ) u_free_behind_first (
      .i_bits (free_behind),
      .o_first(free_behind_first),
      .o_any  (free_behind_any)
  );

  hs_first_one #(
      .WIDTH(ENTRIES)
  ) u_report_free_first (
      .i_bits (freed),
      .o_first(report_free_first),
      .o_any  (report_free_any)
  );

  always_comb begin
    free_pick_nxt = free_pick_r;
    if (alloc_any) begin
      free_pick_nxt = free_behind_any ? free_behind_first : report_free_first;
    end else if (!(|free_pick_r)) begin
      free_pick_nxt = report_free_first;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_pick_r <= {{(ENTRIES - 1) {1'b0}}, 1'b1};
    end else begin
      free_pick_r <= free_pick_nxt;
    end
  end
  // The pending head is the only miss that can be allocated while it is
  // valid, so the write data does not wait for the decision.
  assign alloc_miss = retry_valid ? retry_miss : new_miss_r;

  // PENDING JOIN
  // When a miss allocates an entry, the stored pending words of its page join
  // that entry a cycle later. The words are compared with the allocated key
  // in the allocate cycle and the result is registered with the entry. The
  // word read in that cycle is then the next word, and it joins by the
  // compare of the word it was read from. The head behind the allocating
  // one has already joined through its match register.
  logic [PENDING_DEPTH-1:0] pending_key_hit;
  logic [PENDING_DEPTH-1:0] pending_hit_r;
  logic [      ENTRIES-1:0] pending_entry_r;  // the entry allocated in the last cycle
  logic                     pending_alloc_r;
  waiters_t                 pending_waiters;  // ports of the words that join now

  tracked_miss_t [PENDING_DEPTH-1:0] stored_miss;

  always_comb begin
    for (int word = 0; word < PENDING_DEPTH; word++) begin
      stored_miss[word]     = tracked_miss_t'(stored_bits[word]);
      pending_key_hit[word] = stored_valid[word] && (stored_miss[word].key == alloc_miss.key);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_alloc_r <= 1'b0;
    end else begin
      pending_alloc_r <= alloc_any;
    end
  end

  always_ff @(posedge i_clk) begin
    pending_hit_r   <= pending_key_hit;
    pending_entry_r <= free_pick_r;
  end

  assign pending_join      = pending_alloc_r ? (pending_hit_r & stored_valid) : '0;
  assign pending_join_next = pending_alloc_r && next_valid && (|(pending_hit_r & next_from));

  always_comb begin
    logic [MAX_PORTS-1:0] port;
    pending_waiters = '0;
    for (int word = 0; word < PENDING_DEPTH; word++) begin
      port = port_onehot(stored_miss[word].port);
      for (int index = 0; index < MAX_PORTS; index++) begin
        if (pending_join[word] && port[index]) begin
          pending_waiters.valid[index] = 1'b1;
          pending_waiters.mshr[index]  = pending_waiters.mshr[index] | stored_miss[word].mshr;
        end
      end
    end
    port = port_onehot(next_miss.port);
    for (int index = 0; index < MAX_PORTS; index++) begin
      if (pending_join_next && port[index]) begin
        pending_waiters.valid[index] = 1'b1;
        pending_waiters.mshr[index]  = pending_waiters.mshr[index] | next_miss.mshr;
      end
    end
  end

  // WAITERS
  // The entry to allocate next is free, so nothing reads its waiters or its
  // key. Both are written whenever a miss is present, which keeps the late
  // allocate decision off their wide enables. Joins only reach open entries.
  logic alloc_write;

  assign alloc_write = new_valid_r || retry_valid;

  // A report that frees a taken answer keeps only its late waiters, which
  // get the stored result offered again. Only the registered miss joins a
  // taken answer, and its choice of a taken entry does not depend on the
  // scheduler's ready, so these joins and the keep decision are taken from
  // the first case. A miss that joins the answer in the cycle the scheduler
  // takes it is held apart for a cycle and marked late in the next, which
  // keeps the ready off the wide late marks. The fill report comes two
  // cycles after the take at the earliest.
  logic [MAX_PORTS-1:0] take_late_r;  // joined the answer in the cycle it was taken
  logic [  ENTRIES-1:0] take_entry_r;
  logic [MAX_PORTS-1:0] take_joins;

  always_comb begin
    logic [MAX_PORTS-1:0] new_port;
    new_port   = port_onehot(new_miss_r.port);
    take_joins = (|(decide_case[1].new_join & answer_onehot_r)) ? new_port : '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      late_keep[entry] = (|late_r[entry]) || decide_case[0].new_join[entry];
      if (free[entry] || report_free[entry] || report_retry[entry]) begin
        late_nxt[entry] = '0;
      end else begin
        late_nxt[entry] = late_r[entry] | ((filling[entry] && decide_case[0].new_join[entry]) ? new_port : '0) |
            (take_entry_r[entry] ? take_late_r : '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_r      <= '0;
      take_late_r <= '0;
    end else begin
      late_r      <= late_nxt;
      take_late_r <= answer_take ? take_joins : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    take_entry_r <= answer_onehot_r;
  end

  always_comb begin
    logic [MAX_PORTS-1:0] new_port;
    logic [MAX_PORTS-1:0] retry_port;
    logic [MAX_PORTS-1:0] alloc_port;
    new_port   = port_onehot(new_miss_r.port);
    retry_port = port_onehot(retry_miss.port);
    alloc_port = port_onehot(alloc_miss.port);
    for (int entry = 0; entry < ENTRIES; entry++) begin
      waiters_nxt[entry] = waiters_r[entry];
      if (report_free[entry]) begin
        waiters_nxt[entry].valid = waiters_r[entry].valid & late_r[entry];
      end
      if (pending_alloc_r && pending_entry_r[entry]) begin
        waiters_nxt[entry].valid = waiters_nxt[entry].valid | pending_waiters.valid;
        for (int port = 0; port < MAX_PORTS; port++) begin
          if (pending_waiters.valid[port]) begin
            waiters_nxt[entry].mshr[port] = pending_waiters.mshr[port];
          end
        end
      end
      if (free_pick_r[entry] && alloc_write) begin
        waiters_nxt[entry].valid = alloc_port;
        waiters_nxt[entry].mshr  = '0;
      end
      for (int port = 0; port < MAX_PORTS; port++) begin
        if (free_pick_r[entry] && alloc_write && alloc_port[port]) begin
          waiters_nxt[entry].mshr[port] = alloc_miss.mshr;
        end
        if (new_join[entry] && new_port[port]) begin
          waiters_nxt[entry].valid[port] = 1'b1;
          waiters_nxt[entry].mshr[port]  = new_miss_r.mshr;
        end
        if (retry_join[entry] && retry_port[port]) begin
          waiters_nxt[entry].valid[port] = 1'b1;
          waiters_nxt[entry].mshr[port]  = retry_miss.mshr;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    waiters_r <= waiters_nxt;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (free_pick_r[entry] && alloc_write) begin
        key_r[entry] <= alloc_miss.key;
      end
    end
  end

  // WALK REQUEST
  logic [ENTRIES-1:0] requeue;
  key_t               walk_req_key;

  assign requeue = (report_retry & filling) | expired;

  hs_tracker_walk_pick #(
      .ENTRIES(ENTRIES),
      .KEY_W  ($bits(key_t))
  ) u_walk_pick (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_queued     (queued),
      .i_requeue    (requeue),
      .i_alloc      (alloc_any),
      .i_alloc_write(alloc_write),
      .i_free_pick  (free_pick_r),
      .i_key        (key_r),
      .o_pick       (walk_pick_r),
      .o_load       (walk_req_load),
      .o_request    (walk_req_onehot),
      .o_valid      (walk_req_valid_r),
      .i_ready      (i_walk_req_ready),
      .o_fire       (walk_req_fire),
      .o_entry      (walk_req_entry_r),
      .o_key        (walk_req_key)
  );

  assign o_walk_req_valid = walk_req_valid_r && i_rst_n;
  assign o_walk_req.entry = walk_req_entry_r;
  assign o_walk_req.vpn = walk_req_key.vpn;
  assign o_walk_req.ctx = walk_req_key.ctx;

  // WALK RESULTS
  assign walk_done_onehot = (i_walk_done_valid && i_rst_n) ? entry_onehot(i_walk_done.entry) : '0;
  assign result_write.result = i_walk_done.result;
  assign result_write_bits = result_write;

  hs_ram_2p #(
      .DEPTH(ENTRIES),
      .WIDTH(RESULT_BITS)
  ) u_results (
      .i_clk  (i_clk),
      .i_re   (answer_fetch),
      .i_raddr(answer_pick_index),
      .o_rdata(result_read_bits),
      .i_we   (|walk_done_onehot),
      .i_waddr(i_walk_done.entry[INDEX_W-1:0]),
      .i_wdata(result_write_bits)
  );

  assign result_read = stored_result_t'(result_read_bits);

  // ANSWER
  // The pick is chosen a cycle ahead, which keeps the arbiter off the paths
  // into the answer and the result read. A walk that ends now is picked only
  // when no other entry is done, which keeps the walk done port off the
  // arbitration.
  hs_tracker_rr #(
      .WIDTH     (ENTRIES),
      .REGISTERED(1'b1)
  ) u_answer_rr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_request (offerable_r),
      .i_fallback(walk_done_onehot),
      .i_advance (answer_fetch),
      .o_grant   (answer_pick)
  );

  hs_onehot_index #(
      .WIDTH(ENTRIES)
  ) u_answer_pick_index (
      .i_one_hot(answer_pick),
      .o_index  (answer_pick_index)
  );

  always_comb begin
    answer_pick_entry              = '0;
    answer_pick_entry[INDEX_W-1:0] = answer_pick_index;
  end

  assign answer_take  = o_walk_ans_valid && i_walk_ans_ready;
  // The payload is loaded and the round robin moved without the age check,
  // which keeps the broadcast off their wide enables. A pick at the limit is
  // loaded but never shown as valid, and it leaves the requests anyway.
  assign answer_fetch = (!answer_valid_r || answer_take) && (|answer_pick) && i_rst_n;
  assign answer_load  = answer_fetch && !answer_pick_over;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      answer_valid_r <= 1'b0;
    end else if (!answer_valid_r || answer_take) begin
      answer_valid_r <= (|answer_pick) && !answer_pick_over;
    end
  end

  // ANSWER AGE
  entry_tag_t [ENTRIES-1:0] entry_tag;
  logic       [ENTRIES-1:0] done_nxt;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      entry_tag[entry] = ctx_tag(key_r[entry].ctx, key_r[entry].vpn);
      done_nxt[entry]  = state_nxt[entry] == ENTRY_DONE;
    end
  end

  hs_tracker_answer_age #(
      .ENTRIES(ENTRIES)
  ) u_answer_age (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_inv_valid   (i_inv_valid),
      .i_inv         (i_inv),
      .i_tag         (entry_tag),
      .i_done        (done),
      .i_offered     (offered),
      .i_filling     (filling),
      .i_done_nxt    (done_nxt),
      .i_walk_done   (walk_done_onehot),
      .i_walk_data   (i_walk_done),
      .o_age         (age_r),
      .o_epoch       (epoch_r),
      .o_at_limit    (at_limit_r),
      .o_offerable   (offerable_r),
      .o_expired     (expired),
      .o_cover       (snoop_cover),
      .i_pick        (answer_pick),
      .i_fetch       (answer_fetch),
      .i_answer      (answer_onehot_r),
      .o_pick_over   (answer_pick_over),
      .o_answer_age  (answer_age_r),
      .o_answer_epoch(answer_epoch_r)
  );

  // The offered waiters follow every join until the scheduler takes the answer.
  // Joins are merged here directly, which keeps the entry waiter mux off the
  // path from the key compare. Both outcomes of the scheduler's ready are
  // prepared, so that the ready only selects.
  logic [1:0][ENTRIES-1:0] answer_target;  // [taken]
  logic [1:0]              answer_new_hit;
  logic [1:0]              answer_retry_hit;
  logic [1:0]              answer_refill;  // the pick is loaded

  always_comb begin
    answer_refill[0] = !answer_valid_r && (|answer_pick);
    answer_refill[1] = |answer_pick;
    answer_target[0] = answer_refill[0] ? answer_pick : answer_onehot_r;
    answer_target[1] = answer_refill[1] ? answer_pick : answer_onehot_r;
    for (int taken = 0; taken < 2; taken++) begin
      answer_new_hit[taken]   = |(decide_case[taken].new_join & answer_target[taken]);
      answer_retry_hit[taken] = |(decide_case[taken].retry_join & answer_target[taken]);
    end
  end

  // Both next values are complete before the ready arrives, so it drives
  // only the last select and no wide mux.
  waiters_t [1:0] answer_waiters_case;  // [taken]

  always_comb begin
    for (int taken = 0; taken < 2; taken++) begin
      answer_waiters_case[taken] = answer_refill[taken] ? waiters_r[answer_pick_index] : answer_waiters_r;
      if (answer_new_hit[taken]) begin
        answer_waiters_case[taken].valid[new_miss_r.port] = 1'b1;
        answer_waiters_case[taken].mshr[new_miss_r.port]  = new_miss_r.mshr;
      end
      if (answer_retry_hit[taken]) begin
        answer_waiters_case[taken].valid[retry_miss.port] = 1'b1;
        answer_waiters_case[taken].mshr[retry_miss.port]  = retry_miss.mshr;
      end
    end
  end

  assign answer_waiters_nxt = answer_take ? answer_waiters_case[1] : answer_waiters_case[0];

  always_ff @(posedge i_clk) begin
    answer_waiters_r <= answer_waiters_nxt;
    if (answer_fetch) begin
      answer_entry_r <= answer_pick_entry;
      answer_onehot_r <= answer_pick;
      answer_tag_r <= ctx_tag(key_r[answer_pick_index].ctx, key_r[answer_pick_index].vpn);
      answer_bank_r <= bank_onehot(key_r[answer_pick_index].vpn[BANK_W-1:0]);
    end
  end

  assign o_walk_ans_valid   = answer_valid_r && i_rst_n;
  assign o_walk_ans.entry   = answer_entry_r;
  assign o_walk_ans.epoch   = answer_epoch_r;
  assign o_walk_ans.age     = answer_age_r;
  assign o_walk_ans.tag     = answer_tag_r;
  assign o_walk_ans.bank    = answer_bank_r;
  assign o_walk_ans.waiters = answer_waiters_r;
  assign o_walk_ans.result  = result_read.result;

  // FILL REPORTS
  always_comb begin
    report_free  = '0;
    report_retry = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (i_fill_report_valid[bank] && i_rst_n) begin
        if (i_fill_report[bank].dropped) begin
          report_retry = report_retry | entry_onehot(i_fill_report[bank].entry);
        end else begin
          report_free = report_free | entry_onehot(i_fill_report[bank].entry);
        end
      end
    end
  end

  // STATE UPDATE
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      state_nxt[entry] = state_r[entry];
      case (state_r[entry])
        ENTRY_FREE: begin
          if (alloc[entry]) begin
            state_nxt[entry] = ENTRY_QUEUED;
          end
        end
        ENTRY_QUEUED: begin
          if (walk_req_load && walk_pick_r[entry]) begin
            state_nxt[entry] = ENTRY_REQUEST;
          end
        end
        ENTRY_REQUEST: begin
          if (walk_req_fire && walk_req_onehot[entry]) begin
            state_nxt[entry] = ENTRY_WALKING;
          end
        end
        ENTRY_WALKING: begin
          if (walk_done_onehot[entry]) begin
            state_nxt[entry] = ENTRY_DONE;
          end
        end
        ENTRY_DONE: begin
          if (expired[entry]) begin
            state_nxt[entry] = ENTRY_QUEUED;
          end else if (answer_load && answer_pick[entry]) begin
            state_nxt[entry] = ENTRY_OFFERED;
          end
        end
        ENTRY_OFFERED: begin
          if (answer_take && answer_onehot_r[entry]) begin
            state_nxt[entry] = ENTRY_FILLING;
          end
        end
        ENTRY_FILLING: begin
          if (report_free[entry]) begin
            state_nxt[entry] = late_keep[entry] ? ENTRY_DONE : ENTRY_FREE;
          end else if (report_retry[entry]) begin
            state_nxt[entry] = ENTRY_QUEUED;
          end
        end
        default: begin
          state_nxt[entry] = ENTRY_FREE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {ENTRIES{ENTRY_FREE}};
    end else begin
      state_r <= state_nxt;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (ENTRIES <= (1 << TRACKER_W))
    else $fatal(1, "hs_miss_tracker: entry field too narrow for %0d entries", ENTRIES);
    assert (NUM_BANKS >= 1)
    else $fatal(1, "hs_miss_tracker: no bank");
  end

  // Checker views of the ports and of the joins.
  typedef struct packed {
    logic [TRACKER_W-1:0] entry;
    entry_tag_t           tag;
    walk_result_t         result;
  } answer_fixed_t;

  answer_fixed_t                 answer_fixed;
  logic          [  INDEX_W-1:0] new_join_index;
  logic          [  INDEX_W-1:0] retry_join_index;
  logic                          answer_first;
  logic          [MAX_PORTS-1:0] answer_waiters_now;
  logic          [MAX_PORTS-1:0] answer_waiters_q;
  logic                          waiter_lost;
  logic                          new_rejoin;
  logic                          retry_rejoin;
  logic                          same_port;
  logic          [NUM_BANKS-1:0] miss_hold;
  logic          [NUM_BANKS-1:0] miss_changed;
  bank_req_t     [NUM_BANKS-1:0] miss_q;
  logic                          request_hold;
  logic                          answer_hold;
  int unsigned                   requesting_entries;
  logic                          answer_cover;

  assign answer_fixed.entry  = o_walk_ans.entry;
  assign answer_fixed.tag    = o_walk_ans.tag;
  assign answer_fixed.result = o_walk_ans.result;
  assign answer_waiters_now  = o_walk_ans.waiters.valid;
  assign new_rejoin          = waiters_r[new_join_index].valid[new_miss_r.port];
  assign retry_rejoin        = waiters_r[retry_join_index].valid[retry_miss.port];
  assign same_port           = (new_miss_r.port == retry_miss.port);
  assign miss_hold           = i_miss_valid & ~o_miss_ready;
  assign request_hold        = o_walk_req_valid && !i_walk_req_ready;
  assign answer_hold         = o_walk_ans_valid && !i_walk_ans_ready;
  assign requesting_entries  = $countones(requesting);
  assign waiter_lost         = (answer_waiters_q & ~answer_waiters_now) != '0;
  assign answer_cover        = |(snoop_cover & answer_onehot_r);

  hs_onehot_index #(
      .WIDTH(ENTRIES)
  ) u_new_join_index (
      .i_one_hot(new_join),
      .o_index  (new_join_index)
  );

  hs_onehot_index #(
      .WIDTH(ENTRIES)
  ) u_retry_join_index (
      .i_one_hot(retry_join),
      .o_index  (retry_join_index)
  );

  always_ff @(posedge i_clk) begin
    answer_waiters_q <= answer_waiters_now;
    miss_q           <= i_miss;
    answer_first     <= !answer_hold;
  end

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      miss_changed[bank] = (i_miss[bank] != miss_q[bank]);
    end
  end

  // bank misses and fill reports
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_checks
    a_miss_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_miss_valid[bank] && !o_miss_ready[bank] |=> i_miss_valid[bank]);
    a_miss_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) miss_hold[bank] |=> !miss_changed[bank]);
    a_report_filling :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_report_valid[bank] |-> filling[i_fill_report[bank].entry[INDEX_W-1:0]]);
    for (genvar other = bank + 1; other < NUM_BANKS; other++) begin : g_pair
      a_one_report_per_entry :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_fill_report_valid[bank] && i_fill_report_valid[other] |->
        i_fill_report[bank].entry != i_fill_report[other].entry);
    end
  end

  // Entries and pending slots cover every L1 MSHR, so intake never waits for room.
  a_intake_never_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_miss_valid) |-> intake_open);
  a_one_miss_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_miss_ready));

  // joins
  a_join_new_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|new_join) |-> !new_rejoin);
  a_join_retry_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|retry_join) |-> !retry_rejoin);
  a_join_two_ports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|new_join) && (new_join == retry_join) |-> !same_port);

  // walk requests and results
  a_walk_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_walk_req_valid && !i_walk_req_ready |=> o_walk_req_valid);
  a_walk_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) request_hold |=> $stable(o_walk_req));
  a_walk_req_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_walk_req_valid |-> requesting[walk_req_entry_r[INDEX_W-1:0]]);
  a_one_request_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) requesting_entries == 32'(walk_req_valid_r));
  a_free_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      free_pick_r
  ) && ((free_pick_r & ~free) == '0) && ((|free) == (|free_pick_r)));
  a_walk_done_walking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk_done_valid |-> state_r[i_walk_done.entry[INDEX_W-1:0]] == ENTRY_WALKING);
  a_alloc_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (alloc & ~free_pick_r) == '0 && (alloc_any -> alloc_write));
  a_take_late_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take_late_r != '0) |-> $onehot(take_entry_r) && ((take_entry_r & ~filling & ~report_free & ~report_retry) == '0)
    && ((take_entry_r & (report_free | report_retry)) == '0));
  a_open_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r == ~(free | filling));
  a_free_pick_refill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    free_pick_r == '0 && report_free_any |=> free_pick_r != '0);

  // answers
  a_answer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_walk_ans_valid && !i_walk_ans_ready |=> o_walk_ans_valid);
  a_answer_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) answer_hold |=> $stable(answer_fixed));
  a_answer_waiters_grow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) answer_hold |=> !waiter_lost);
  a_answer_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_walk_ans_valid |-> state_r[answer_entry_r] == ENTRY_OFFERED);
  a_answer_has_waiter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_walk_ans_valid |-> (|answer_waiters_now));
  a_answer_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_walk_ans_valid |-> answer_onehot_r == entry_onehot(
      answer_entry_r
  ));
  // Done entries at the age limit leave the arbitration, so only those under
  // it must find a pick. An answer offered again after its fill report
  // enters the arbitration a cycle after it is done.
  logic [ENTRIES-1:0] redone_r;

  always_ff @(posedge i_clk) begin
    redone_r <= report_free & late_keep;
  end

  a_answer_pick_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((answer_pick & ~done) == '0) && ((|(done & ~at_limit_r & ~redone_r)) -> (|answer_pick)));
  a_answer_waiters_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_walk_ans_valid |-> o_walk_ans.waiters == waiters_r[answer_entry_r]);
  a_pick_not_walking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) answer_fetch |-> (answer_pick & walk_done_onehot) == '0);

  // answer age and epoch
  // The answer on offer follows the broadcasts exactly as its entry does, so
  // its age and epoch are those of its entry in every cycle.
  a_answer_age_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_walk_ans_valid |-> o_walk_ans.age == age_r[answer_entry_r]);
  a_answer_epoch_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_walk_ans_valid |-> o_walk_ans.epoch == epoch_r[answer_entry_r]);
  a_answer_age_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_walk_ans_valid && answer_first |-> o_walk_ans.age < AGE_LIMIT);
  a_expired_not_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) answer_load |-> (answer_pick & expired) == '0);
  a_offer_over_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) answer_load |-> (answer_pick & snoop_cover) == '0);
  a_offered_cover_ages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    answer_hold && answer_cover |=> o_walk_ans.age >= AGE_LIMIT);
  // Only a covering broadcast takes an answer on offer to the limit.
  a_offered_under_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    answer_hold && !answer_cover && o_walk_ans.age < AGE_LIMIT |=> o_walk_ans.age < AGE_LIMIT);
`endif

endmodule
