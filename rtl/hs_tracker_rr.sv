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

  // GRANT
  if (REGISTERED) begin : g_registered
    // The grant in use leaves the requests and moves the pointer before the
    // next grant is chosen, so the order is that of the combinational arbiter.
    // Both outcomes are prepared, which keeps the advance off the arbitration.
    // The requesters above each outcome are registered with it, so the move
    // starts from a register and not from a prefix OR of the grant.
    logic [WIDTH-1:0] grant_r;
    logic [WIDTH-1:0] grant_above_r;  // requesters after grant_r
    logic [1:0][WIDTH-1:0] request;  // [move]
    logic [1:0][WIDTH-1:0] masked;
    logic [1:0][WIDTH-1:0] first_masked;
    logic [1:0][WIDTH-1:0] first_request;
    logic [1:0] any_masked;
    logic [1:0] any_request;
    logic [1:0][WIDTH-1:0] grant_next;
    logic [1:0][WIDTH-1:0] above_next;
    logic move;

    assign move       = i_advance && (|grant_r);
    assign request[0] = i_request;
    assign masked[0]  = i_request & above_mask_r;
    assign request[1] = i_request & ~grant_r;
    assign masked[1]  = i_request & grant_above_r;

    for (genvar outcome = 0; outcome < 2; outcome++) begin : g_outcome
      hs_first_one #(
          .WIDTH(WIDTH)
      ) u_first_masked (
          .i_bits (masked[outcome]),
          .o_first(first_masked[outcome]),
          .o_any  (any_masked[outcome])
      );

      hs_first_one #(
          .WIDTH(WIDTH)
      ) u_first_request (
          .i_bits (request[outcome]),
          .o_first(first_request[outcome]),
          .o_any  (any_request[outcome])
      );

      // Selects rather than branches, so that an unknown mask shows on the grant
      assign grant_next[outcome] = any_masked[outcome] ? first_masked[outcome] :
          any_request[outcome] ? first_request[outcome] : i_fallback;
      assign above_next[outcome] = any_masked[outcome] ? bits_above(
          masked[outcome]
      ) : any_request[outcome] ? bits_above(
          request[outcome]
      ) : bits_above(
          i_fallback
      );
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        above_mask_r  <= '0;
        grant_r       <= '0;
        grant_above_r <= '0;
      end else begin
        if (move) begin
          above_mask_r <= grant_above_r;
        end
        grant_r       <= grant_next[move];
        grant_above_r <= above_next[move];
      end
    end

    assign o_grant = grant_r;
  end else begin : g_direct
    logic [WIDTH-1:0] grant;
    logic [WIDTH-1:0] masked;
    logic [WIDTH-1:0] first_masked;
    logic [WIDTH-1:0] first_request;
    logic             any_masked;
    logic             any_request;

    assign masked = i_request & above_mask_r;

    hs_first_one #(
        .WIDTH(WIDTH)
    ) u_first_masked (
        .i_bits (masked),
        .o_first(first_masked),
        .o_any  (any_masked)
    );

    hs_first_one #(
        .WIDTH(WIDTH)
    ) u_first_request (
        .i_bits (i_request),
        .o_first(first_request),
        .o_any  (any_request)
    );

    // A select rather than a branch, so that an unknown mask shows on the grant
    assign grant = any_masked ? first_masked : any_request ? first_request : i_fallback;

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
