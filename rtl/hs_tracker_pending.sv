// Pending-miss FIFO in RAM with a registered head.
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
    input  logic               i_pop,
    output logic [COUNT_W-1:0] o_count        // entries in RAM, the head excluded
);

  logic [  PTR_W-1:0] write_ptr_r;
  logic [  PTR_W-1:0] read_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic               head_valid_r;
  logic               read;
  logic               ram_read;
  logic               ram_write;

  function automatic logic [PTR_W-1:0] ptr_next(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // HEAD REFILL
  // The head register is the RAM's own read register, so a word is read only
  // when the head is empty or leaves in this cycle.
  assign read = (count_r != '0) && (!head_valid_r || i_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r  <= '0;
      read_ptr_r   <= '0;
      count_r      <= '0;
      head_valid_r <= 1'b0;
    end else begin
      if (i_push) begin
        write_ptr_r <= ptr_next(write_ptr_r);
      end
      if (read) begin
        read_ptr_r <= ptr_next(read_ptr_r);
      end
      count_r      <= count_r + COUNT_W'(i_push) - COUNT_W'(read);
      head_valid_r <= read || (head_valid_r && !i_pop);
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
      .o_rdata(o_head),
      .i_we   (ram_write),
      .i_waddr(write_ptr_r),
      .i_wdata(i_push_data)
  );

  assign o_head_valid = head_valid_r;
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
