// Round-robin arbiter with a one-hot grant.
module hs_tracker_rr #(
    parameter int unsigned WIDTH = 4
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_request,
    input  logic             i_advance,  // the grant was used, move past it
    output logic [WIDTH-1:0] o_grant
);

  logic [WIDTH-1:0] above_mask_r;  // requesters after the last grant
  logic [WIDTH-1:0] masked;
  logic [WIDTH-1:0] masked_first;
  logic [WIDTH-1:0] plain_first;

  function automatic logic [WIDTH-1:0] first_one(logic [WIDTH-1:0] bits);
    logic [WIDTH-1:0] result;
    logic             found;
    result = '0;
    found  = 1'b0;
    for (int index = 0; index < WIDTH; index++) begin
      result[index] = bits[index] && !found;
      found         = found || bits[index];
    end
    return result;
  endfunction

  function automatic logic [WIDTH-1:0] bits_above(logic [WIDTH-1:0] onehot);
    logic [WIDTH-1:0] result;
    logic             seen;
    result = '0;
    seen   = 1'b0;
    for (int index = 0; index < WIDTH; index++) begin
      result[index] = seen;
      seen          = seen || onehot[index];
    end
    return result;
  endfunction

  // GRANT
  assign masked       = i_request & above_mask_r;
  assign masked_first = first_one(masked);
  assign plain_first  = first_one(i_request);
  assign o_grant      = (|masked) ? masked_first : plain_first;

  // POINTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      above_mask_r <= '0;
    end else if (i_advance && (|o_grant)) begin
      above_mask_r <= bits_above(o_grant);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_request) == '0);
  a_grant_when_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_request) == (|o_grant));
`endif

endmodule
