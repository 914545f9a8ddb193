// Round-robin arbiter over the walk contexts.
module hs_walk_arbiter #(
  parameter  int unsigned N       = 16,
  localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic               i_clk,
  input  logic               i_rst_n,
  input  logic [      N-1:0] i_request,
  input  logic               i_advance,  // the grant is taken this cycle
  output logic               o_valid,
  output logic [INDEX_W-1:0] o_index
);

  logic [INDEX_W-1:0] last_r;
  logic [INDEX_W-1:0] last_nxt;

  // GRANT
  // Requests above the last grant go first, then the rest from the bottom.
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

  assign o_index   = upper_any ? upper_index : lower_index;
  assign last_nxt  = (o_valid && i_advance) ? o_index : last_r;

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

endmodule
