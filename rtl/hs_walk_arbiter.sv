// Round-robin arbiter over the walk contexts, combinational or registered a cycle ahead.
module hs_walk_arbiter #(
  parameter  int unsigned N          = 16,
  parameter  bit          REGISTERED = 1'b0,  // grant from a register, chosen a cycle ahead
  localparam int unsigned INDEX_W    = (N > 1) ? $clog2(N) : 1
) (
  input  logic               i_clk,
  input  logic               i_rst_n,
  input  logic [      N-1:0] i_request,  // with REGISTERED, the requests of the next cycle
  input  logic               i_advance,  // the grant is taken this cycle
  output logic               o_valid,
  output logic [      N-1:0] o_grant,
  output logic [INDEX_W-1:0] o_index
);

  // Bits set after the lowest set bit, by a prefix OR in log steps.
  function automatic logic [N-1:0] after_lowest(logic [N-1:0] bits);
    logic [N-1:0] after;
    after = bits << 1;
    for (int shift = 1; shift < N; shift = shift * 2) begin
      after = after | (after << shift);
    end
    return after;
  endfunction

  // GRANT
  // Requests above the last grant go first, then the rest from the bottom.
  if (REGISTERED) begin : g_registered
    // The grant in use leaves the requests and moves the pointer before the
    // next grant is chosen, so the order is that of the combinational
    // arbiter, one cycle later. The select nets of the user then start at
    // the grant register and not at the request decode.
    logic [N-1:0] grant_r;
    logic [N-1:0] grant_above_r;  // bits after grant_r
    logic [N-1:0] above_r;  // bits after the last grant taken
    logic         move;
    logic [N-1:0] left;
    logic [N-1:0] above;
    logic [N-1:0] upper;
    logic [N-1:0] upper_after;
    logic [N-1:0] left_after;
    logic [N-1:0] grant_nxt;
    logic [N-1:0] grant_above_nxt;

    assign move            = i_advance && (|grant_r);
    assign left            = move ? (i_request & ~grant_r) : i_request;
    assign above           = move ? grant_above_r : above_r;
    assign upper           = left & above;
    assign upper_after     = after_lowest(upper);
    assign left_after      = after_lowest(left);
    assign grant_nxt       = (|upper) ? (upper & ~upper_after) : (left & ~left_after);
    assign grant_above_nxt = (|upper) ? upper_after : left_after;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        grant_r       <= '0;
        grant_above_r <= '0;
        above_r       <= '0;
      end else begin
        grant_r       <= grant_nxt;
        grant_above_r <= grant_above_nxt;
        if (move) begin
          above_r <= grant_above_r;
        end
      end
    end

    hs_onehot_index #(
        .WIDTH(N)
    ) u_index (
        .i_one_hot(grant_r),
        .o_index  (o_index)
    );

    assign o_grant = grant_r;
    assign o_valid = |grant_r;

    // ASSERTIONS
`ifndef SYNTHESIS
    logic [N-1:0] request_q;

    always_ff @(posedge i_clk) begin
      request_q <= i_rst_n ? left : '0;
    end

    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant_r))
    else $error("grant not one-hot");
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant_r & ~request_q) == '0)
    else $error("grant without a request");
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (|request_q) == (|grant_r))
    else $error("request without a grant");
`endif
  end else begin : g_direct
    logic [INDEX_W-1:0] last_r;
    logic [INDEX_W-1:0] last_nxt;
    logic [      N-1:0] upper;
    logic               upper_any;
    logic [INDEX_W-1:0] upper_index;
    logic [INDEX_W-1:0] lower_index;

    always_comb begin
      for (int unsigned index = 0; index < N; index++) begin
        upper[index] = i_request[index] && (index > 32'(last_r));
      end
    end

    hs_first_index #(
        .WIDTH(N)
    ) u_upper (
        .i_bits (upper),
        .o_index(upper_index),
        .o_any  (upper_any)
    );

    hs_first_index #(
        .WIDTH(N)
    ) u_lower (
        .i_bits (i_request),
        .o_index(lower_index),
        .o_any  (o_valid)
    );

    assign o_index  = upper_any ? upper_index : lower_index;
    assign last_nxt = (o_valid && i_advance) ? o_index : last_r;

    always_comb begin
      o_grant = '0;
      o_grant[o_index] = o_valid;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        last_r <= '0;
      end else begin
        last_r <= last_nxt;
      end
    end

    // ASSERTIONS
`ifndef SYNTHESIS
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> i_request[o_index])
    else $error("grant without a request");
`endif
  end

endmodule
