// Pending-miss FIFO in flops with a registered head, the following word and every stored word on view.
module hs_tracker_pending #(
    parameter  int unsigned DEPTH   = 32,
    parameter  int unsigned WIDTH   = 64,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_push,
    input  logic [           WIDTH-1:0] i_push_data,
    output logic                        o_head_valid,   // a head that has not joined an entry
    output logic [           WIDTH-1:0] o_head,
    output logic                        o_next_valid,
    output logic [           WIDTH-1:0] o_next,         // the word behind the head
    output logic                        o_head_load,    // the next word becomes the head on this edge
    input  logic                        i_pop,
    output logic [         COUNT_W-1:0] o_count,        // stored words, the head and next word excluded
    output logic                        o_empty,
    output logic [           DEPTH-1:0] o_word_valid,   // stored words that have not joined an entry
    output logic [DEPTH-1:0][WIDTH-1:0] o_words,
    input  logic [           DEPTH-1:0] i_join_words,   // stored words that join an entry now
    input  logic                        i_join_next     // the next word joins an entry now
);

  logic [  PTR_W-1:0]            write_ptr_r;
  logic [  PTR_W-1:0]            read_ptr_r;
  logic [COUNT_W-1:0]            count_r;
  logic                          next_valid_r;
  logic                          next_joined_r;
  logic                          head_valid_r;
  logic                          head_joined_r;
  logic [  WIDTH-1:0]            head_r;
  logic [  WIDTH-1:0]            next_r;
  logic [  DEPTH-1:0][WIDTH-1:0] mem_r;
  logic [  DEPTH-1:0]            stored_r;  // written and not yet read
  logic [  DEPTH-1:0]            joined_r;
  logic [  DEPTH-1:0]            joined_now;
  logic                          pop;
  logic                          head_load;
  logic                          read;

  function automatic logic [PTR_W-1:0] ptr_next(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // HEAD REFILL
  // A word that joined an entry while it waited leaves the head by itself.
  assign pop       = i_pop || (head_valid_r && head_joined_r);
  assign head_load = next_valid_r && (!head_valid_r || pop);
  assign read      = (count_r != '0) && (!next_valid_r || head_load);

  assign joined_now = joined_r | i_join_words;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r  <= '0;
      read_ptr_r   <= '0;
      count_r      <= '0;
      next_valid_r <= 1'b0;
      head_valid_r <= 1'b0;
      stored_r     <= '0;
      joined_r     <= '0;
      next_joined_r <= 1'b0;
      head_joined_r <= 1'b0;
    end else begin
      if (i_push) begin
        write_ptr_r <= ptr_next(write_ptr_r);
      end
      if (read) begin
        read_ptr_r <= ptr_next(read_ptr_r);
      end
      count_r      <= count_r + COUNT_W'(i_push) - COUNT_W'(read);
      next_valid_r <= read || (next_valid_r && !head_load);
      head_valid_r <= head_load || (head_valid_r && !pop);
      for (int word = 0; word < DEPTH; word++) begin
        if (i_push && write_ptr_r == PTR_W'(word)) begin
          stored_r[word] <= 1'b1;
          joined_r[word] <= 1'b0;
        end else begin
          joined_r[word] <= joined_now[word];
          if (read && read_ptr_r == PTR_W'(word)) begin
            stored_r[word] <= 1'b0;
          end
        end
      end
      if (read) begin
        next_joined_r <= joined_now[read_ptr_r];
      end else begin
        next_joined_r <= next_joined_r || i_join_next;
      end
      if (head_load) begin
        head_joined_r <= next_joined_r || i_join_next;
      end
    end
  end

  // STORAGE
  always_ff @(posedge i_clk) begin
    for (int word = 0; word < DEPTH; word++) begin
      if (i_push && write_ptr_r == PTR_W'(word)) begin
        mem_r[word] <= i_push_data;
      end
    end
    if (read) begin
      next_r <= mem_r[read_ptr_r];
    end
    if (head_load) begin
      head_r <= next_r;
    end
  end

  assign o_head_valid = head_valid_r && !head_joined_r;
  assign o_head       = head_r;
  assign o_next_valid = next_valid_r;
  assign o_next       = next_r;
  assign o_head_load  = head_load;
  assign o_count      = count_r;
  assign o_empty      = !head_valid_r && !next_valid_r && (count_r == '0);
  assign o_word_valid = stored_r & ~joined_r;
  assign o_words      = mem_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_push && (count_r == COUNT_W'(DEPTH))));
  a_pop_needs_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_pop && !o_head_valid));
  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));
  a_join_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_join_words & ~o_word_valid) == '0);
  a_join_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_join_next |-> next_valid_r && !next_joined_r);
  a_stored_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(stored_r) == 32'(count_r));
`endif

endmodule
