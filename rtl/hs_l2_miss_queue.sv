// Bank miss queue toward the miss tracker.
module hs_l2_miss_queue
  import hs_pkg::bank_req_t;
#(
  parameter  int unsigned DEPTH   = hs_pkg::BANK_MISS_DEPTH,
  localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic                    i_write,     // i_push_req may be pushed, the tail slot is free
  input  logic                    i_push,
  input  bank_req_t               i_push_req,
  output logic                    o_valid,
  input  logic                    i_ready,
  output bank_req_t               o_req,
  output logic      [COUNT_W-1:0] o_count
);

  bank_req_t               slots_r      [DEPTH];
  logic      [INDEX_W-1:0] head_r;
  logic      [INDEX_W-1:0] head_nxt;
  logic      [INDEX_W-1:0] tail_r;
  logic      [INDEX_W-1:0] tail_nxt;
  logic      [COUNT_W-1:0] count_r;
  logic      [COUNT_W-1:0] count_nxt;
  logic      [COUNT_W-1:0] count_kept;
  logic      [COUNT_W-1:0] count_pushed;
  logic                    pop;

  // POINTERS
  function automatic logic [INDEX_W-1:0] next_index(logic [INDEX_W-1:0] index);
    return (index == INDEX_W'(DEPTH - 1)) ? '0 : index + 1'b1;
  endfunction

  assign pop = o_valid && i_ready;

  // The push decision arrives late, so it only selects between two counts.
  assign count_kept = count_r - COUNT_W'(pop);
  assign count_pushed = count_r + 1'b1 - COUNT_W'(pop);

  always_comb begin
    head_nxt  = pop ? next_index(head_r) : head_r;
    tail_nxt  = i_push ? next_index(tail_r) : tail_r;
    count_nxt = i_push ? count_pushed : count_kept;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      head_r  <= head_nxt;
      tail_r  <= tail_nxt;
      count_r <= count_nxt;
    end
  end

  // STORAGE
  // The free tail slot is written for every candidate, so that the late push
  // decision only moves the tail and not the enables of the slot registers.
  always_ff @(posedge i_clk) begin
    if (i_write) begin
      slots_r[tail_r] <= i_push_req;
    end
  end

  // OUTPUTS
  assign o_valid = count_r != '0;  // the tracker's ready is low in reset
  assign o_req   = slots_r[head_r];
  assign o_count = count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> (count_r != COUNT_W'(DEPTH)) || pop)
  else $error("hs_l2_miss_queue: push into a full queue");

  a_write_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_write |-> (count_r != COUNT_W'(DEPTH)) || pop)
  else $error("hs_l2_miss_queue: tail written in a full queue");

  a_push_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> i_write)
  else $error("hs_l2_miss_queue: push without its write");

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH))
  else $error("hs_l2_miss_queue: count out of range");

  a_payload_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
    o_req
  ))
  else $error("hs_l2_miss_queue: head changed while not taken");
`endif

endmodule
