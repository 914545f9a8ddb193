// Round-robin arbiter with a one-hot grant, combinational or registered a cycle ahead.
module hs_tracker_rr #(
    parameter int unsigned WIDTH = 4,
    parameter bit REGISTERED = 1'b0  // grant from a register, chosen a cycle ahead
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_request,   // with REGISTERED, a grant in use leaves them
    input  logic [WIDTH-1:0] i_fallback,  // one-hot, granted only when no request is raised
    input  logic             i_advance,   // the grant was used, move past it
    output logic [WIDTH-1:0] o_grant
);

  logic [WIDTH-1:0] above_mask_r;  // requesters after the last grant

  // Prefix OR of the bits below each position, in log depth.
  function automatic logic [WIDTH-1:0] bits_above(logic [WIDTH-1:0] bits);
    logic [WIDTH-1:0] seen;
    seen = bits << 1;
    for (int shift = 1; shift < WIDTH; shift = shift * 2) begin
      seen = seen | (seen << shift);
    end
    return seen;
  endfunction

  function automatic logic [WIDTH-1:0] first_one(logic [WIDTH-1:0] bits);
    return bits & ~bits_above(bits);
  endfunction

  function automatic logic [WIDTH-1:0] arbitrate(logic [WIDTH-1:0] request, logic [WIDTH-1:0] mask,
                                                 logic [WIDTH-1:0] fallback);
    logic [WIDTH-1:0] masked;
    masked = request & mask;
    if (|masked) begin
      return first_one(masked);
    end else if (|request) begin
      return first_one(request);
    end
    return fallback;
  endfunction

  // GRANT
  if (REGISTERED) begin : g_registered
    // The grant in use leaves the requests and moves the pointer before the
    // next grant is chosen, so the order is that of the combinational arbiter.
    // Both outcomes are prepared, which keeps the advance off the arbitration.
    logic [WIDTH-1:0] grant_r;
    logic [WIDTH-1:0] grant_stay;
    logic [WIDTH-1:0] grant_move;
    logic             move;

    assign move       = i_advance && (|grant_r);
    assign grant_stay = arbitrate(i_request, above_mask_r, i_fallback);
    assign grant_move = arbitrate(i_request & ~grant_r, bits_above(grant_r), i_fallback);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        above_mask_r <= '0;
        grant_r      <= '0;
      end else begin
        if (move) begin
          above_mask_r <= bits_above(grant_r);
        end
        grant_r <= move ? grant_move : grant_stay;
      end
    end

    assign o_grant = grant_r;
  end else begin : g_direct
    logic [WIDTH-1:0] grant;

    assign grant = arbitrate(i_request, above_mask_r, i_fallback);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        above_mask_r <= '0;
      end else if (i_advance && (|grant)) begin
        above_mask_r <= bits_above(grant);
      end
    end

    assign o_grant = grant;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [WIDTH-1:0] check_request;
  if (REGISTERED) begin : g_check_registered
    logic [WIDTH-1:0] request_q;
    always_ff @(posedge i_clk)
      request_q <= i_rst_n ? ((i_request & ~(i_advance ? o_grant : '0)) | i_fallback) : '0;
    assign check_request = request_q;
  end else begin : g_check_direct
    assign check_request = i_request | i_fallback;
  end

  a_fallback_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_fallback));
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~check_request) == '0);
  a_grant_when_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|check_request) == (|o_grant));
`endif

endmodule
