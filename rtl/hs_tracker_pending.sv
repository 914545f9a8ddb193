// Pending-miss queue: stored words in flops, oldest first, with a registered head and the following word on view.
module hs_tracker_pending #(
    parameter  int unsigned DEPTH   = 32,
    parameter  int unsigned WIDTH   = 64,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_push,
    input  logic                        i_push_soon,    // a push may come now, known early
    input  logic [           WIDTH-1:0] i_push_data,
    output logic                        o_head_valid,   // a head that has not joined an entry
    output logic [           WIDTH-1:0] o_head,
    output logic                        o_next_valid,   // a next word that has not joined an entry
    output logic [           WIDTH-1:0] o_next,         // the word behind the head
    output logic [           DEPTH-1:0] o_next_from,    // the stored word read into it in the last cycle
    output logic                        o_head_load,    // the next word becomes the head on this edge
    input  logic                        i_pop,
    output logic [         COUNT_W-1:0] o_count,        // stored words, the head and next word excluded
    output logic                        o_empty,
    output logic [           DEPTH-1:0] o_word_valid,   // stored words
    output logic [DEPTH-1:0][WIDTH-1:0] o_words,
    input  logic [           DEPTH-1:0] i_join_words,   // stored words that join an entry now
    input  logic                        i_join_next     // the next word joins an entry now
);

  logic [COUNT_W-1:0]            count_r;
  logic                          next_valid_r;
  logic                          next_joined_r;
  logic                          next_live;
  logic                          head_valid_r;
  logic                          head_joined_r;
  logic                          head_live_r;  // valid and not joined, registered for the decision
  logic [  DEPTH-1:0]            next_from_r;
  logic [  WIDTH-1:0]            head_r;
  logic [  WIDTH-1:0]            next_r;
  logic [  DEPTH-1:0][WIDTH-1:0] mem_r;
  logic [  DEPTH-1:0]            stored_r;
  logic [  DEPTH-1:0]            push_pick_r;  // the free word to write next
  logic [  DEPTH-1:0]            push_pick_nxt;
  logic [  DEPTH-1:0]            candidates;
  logic [  DEPTH-1:0]            oldest;
  logic [  DEPTH-1:0]            read_word;
  logic [  DEPTH-1:0]            push_word;
  logic [  WIDTH-1:0]            read_data;
  logic                          pop;
  logic                          head_load;
  logic                          read;

  // HEAD REFILL
  // A word that joined an entry while it waited leaves the head or the next
  // register by itself, so it never holds up the words behind it.
  assign next_live = next_valid_r && !next_joined_r;
  assign pop       = i_pop || (head_valid_r && head_joined_r);
  assign head_load = next_live && (!head_valid_r || pop);
  assign read      = (candidates != '0) && (!next_live || head_load);

  // OLDEST STORED WORD
  // Stored words are kept in any free word and read oldest first. A word that
  // joins an entry now leaves at once, so it is never read.
  // The age matrix and the data take the word to write next whenever a push
  // may come. The word is free until then and is rewritten when it is really
  // pushed, so the late push decision stays off their wide enables.
  logic [DEPTH-1:0] write_word;

  assign candidates = stored_r & ~i_join_words;
  assign push_word  = (i_push && i_rst_n) ? push_pick_r : '0;
  assign write_word = (i_push_soon && i_rst_n) ? push_pick_r : '0;

  hs_tracker_age #(
      .ENTRIES(DEPTH)
  ) u_age (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_enqueue(write_word),
      .i_queued (candidates),
      .o_oldest (oldest)
  );

  assign read_word = read ? oldest : '0;

  always_comb begin
    read_data = '0;
    for (int word = 0; word < DEPTH; word++) begin
      if (oldest[word]) begin
        read_data = read_data | mem_r[word];
      end
    end
  end

  // PUSH PICK
  // The word to write is chosen a cycle ahead. Whenever a push may come the
  // pick moves on to another free word, and the push itself only decides
  // whether the last free word stays picked. A full store picks the word
  // freed in the cycle after it is freed, from the stored bits, which keeps
  // the late pop and push decisions off the pick. No push can come in that
  // cycle, because the intake counts the two misses it has registered.
  logic [DEPTH-1:0] free_behind;
  logic [DEPTH-1:0] free_behind_first;
  logic [DEPTH-1:0] free_first;
  logic             free_behind_any;
  logic             free_any;

  assign free_behind = ~stored_r & ~push_pick_r;

  hs_first_one #(
      .WIDTH(DEPTH)
  ) u_free_behind_first (
      .i_bits (free_behind),
      .o_first(free_behind_first),
      .o_any  (free_behind_any)
  );

  hs_first_one #(
      .WIDTH(DEPTH)
  ) u_free_first (
      .i_bits (~stored_r),
      .o_first(free_first),
      .o_any  (free_any)
  );

  always_comb begin
    push_pick_nxt = push_pick_r;
    if (i_push_soon) begin
      if (free_behind_any) begin
        push_pick_nxt = free_behind_first;
      end else if (i_push) begin
        push_pick_nxt = '0;
      end
    end else if (push_pick_r == '0 && free_any) begin
      push_pick_nxt = free_first;
    end
  end

  // COUNT AND STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r       <= '0;
      next_valid_r  <= 1'b0;
      head_valid_r  <= 1'b0;
      head_live_r   <= 1'b0;
      next_from_r   <= '0;
      next_joined_r <= 1'b0;
      head_joined_r <= 1'b0;
      stored_r      <= '0;
      push_pick_r   <= {{(DEPTH - 1) {1'b0}}, 1'b1};
    end else begin
      count_r       <= count_r + COUNT_W'(i_push) - COUNT_W'(read) - COUNT_W'($countones(stored_r & i_join_words));
      next_valid_r  <= read || (next_live && !head_load);
      head_valid_r  <= head_load || (head_valid_r && !pop);
      head_live_r   <= head_load ? !i_join_next : (head_live_r && !pop);
      next_from_r   <= read_word;
      next_joined_r <= !read && i_join_next;
      if (head_load) begin
        head_joined_r <= i_join_next;
      end
      stored_r    <= (stored_r & ~read_word & ~i_join_words) | push_word;
      push_pick_r <= push_pick_nxt;
    end
  end

  // STORAGE
  // Words are written only out of reset, so a push during reset leaves them
  // as they were.
  always_ff @(posedge i_clk) begin
    for (int word = 0; word < DEPTH; word++) begin
      if (write_word[word]) begin
        mem_r[word] <= i_push_data;
      end
    end
    if (read && i_rst_n) begin
      next_r <= read_data;
    end
    if (head_load) begin
      head_r <= next_r;
    end
  end

  assign o_head_valid = head_live_r;
  assign o_next_from  = next_from_r;
  assign o_head       = head_r;
  assign o_next_valid = next_live;
  assign o_next       = next_r;
  assign o_head_load  = head_load;
  assign o_count      = count_r;
  // The empty flag is registered from the next state, which keeps the count
  // decode off the tracker's late-waiter paths. An empty store has a zero count.
  logic empty_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      empty_r <= 1'b1;
    end else begin
      empty_r <= !(head_load || (head_valid_r && !pop)) && !(read || (next_live && !head_load))
              && (((stored_r & ~read_word & ~i_join_words) | push_word) == '0);
    end
  end

  assign o_empty      = empty_r;
  assign o_word_valid = stored_r;
  assign o_words      = mem_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_push && (push_pick_r == '0)));
  a_pop_needs_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_pop && !o_head_valid));
  a_count_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(stored_r) == 32'(count_r));
  a_push_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(push_pick_r) && ((push_pick_r & stored_r) == '0) && ((stored_r == '1) -> (push_pick_r == '0)));
  a_push_pick_refill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_pick_r == '0 && stored_r != '1 |=> push_pick_r != '0);
  a_join_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_join_words & ~stored_r) == '0);
  a_head_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_live_r == (head_valid_r && !head_joined_r));
  a_push_soon :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> i_push_soon);
  a_join_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_join_next |-> next_live);
  a_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    empty_r == (!head_valid_r && !next_valid_r && (count_r == '0)));
`endif

endmodule
