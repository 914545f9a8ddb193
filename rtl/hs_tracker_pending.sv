// Pending-miss FIFO in RAM with a registered head and the following word on view.
module hs_tracker_pending #(
    parameter  int unsigned DEPTH   = 32,
    parameter  int unsigned WIDTH   = 64,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_push_data,
    output logic               o_head_valid,
    output logic [  WIDTH-1:0] o_head,
    output logic               o_next_valid,
    output logic [  WIDTH-1:0] o_next,        // the word behind the head
    output logic               o_head_load,   // the next word becomes the head on this edge
    input  logic               i_pop,
    output logic [COUNT_W-1:0] o_count        // entries in RAM, the head and next word excluded
);

  logic [  PTR_W-1:0] write_ptr_r;
  logic [  PTR_W-1:0] read_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic               next_valid_r;
  logic               head_valid_r;
  logic [  WIDTH-1:0] head_r;
  logic [  WIDTH-1:0] next_word;
  logic               head_load;
  logic               read;
  logic               ram_read;
  logic               ram_write;

  function automatic logic [PTR_W-1:0] ptr_next(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // HEAD REFILL
  // The next word is the RAM's own read register. The head is a separate
  // register so that users can compare the next word a cycle before it is
  // the head.
  assign head_load = next_valid_r && (!head_valid_r || i_pop);
  assign read      = (count_r != '0) && (!next_valid_r || head_load);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r  <= '0;
      read_ptr_r   <= '0;
      count_r      <= '0;
      next_valid_r <= 1'b0;
      head_valid_r <= 1'b0;
    end else begin
      if (i_push) begin
        write_ptr_r <= ptr_next(write_ptr_r);
      end
      if (read) begin
        read_ptr_r <= ptr_next(read_ptr_r);
      end
      count_r      <= count_r + COUNT_W'(i_push) - COUNT_W'(read);
      next_valid_r <= read || (next_valid_r && !head_load);
      head_valid_r <= head_load || (head_valid_r && !i_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_load) begin
      head_r <= next_word;
    end
  end

  // STORAGE
  assign ram_read  = read && i_rst_n;
  assign ram_write = i_push && i_rst_n;

  hs_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (ram_read),
      .i_raddr(read_ptr_r),
      .o_rdata(next_word),
      .i_we   (ram_write),
      .i_waddr(write_ptr_r),
      .i_wdata(i_push_data)
  );

  assign o_head_valid = head_valid_r;
  assign o_head       = head_r;
  assign o_next_valid = next_valid_r;
  assign o_next       = next_word;
  assign o_head_load  = head_load;
  assign o_count      = count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_push && (count_r == COUNT_W'(DEPTH))));
  a_pop_needs_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_pop && !head_valid_r));
  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));
`endif

endmodule
