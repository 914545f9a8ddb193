// Lowest set bit of a vector as a one-hot vector, in log depth.
module hs_first_one #(
    parameter int unsigned WIDTH = 4
) (
    input  logic [WIDTH-1:0] i_bits,
    output logic [WIDTH-1:0] o_first,
    output logic             o_any
);

  // PREFIX OR OF THE BITS BELOW
  logic [WIDTH-1:0] below;

  always_comb begin
    below = i_bits << 1;
    for (int shift = 1; shift < WIDTH; shift = shift * 2) begin
      below = below | (below << shift);
    end
  end

  assign o_first = i_bits & ~below;
  assign o_any   = |i_bits;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Unknown bits are skipped, since a select whose result is not used may see them,
  // and so is the start, before any register that feeds the select is reset.
  always_comb begin
    if (!$isunknown(i_bits) && $time > 0) begin
      assert ($onehot0(o_first));
      assert ((o_first == '0) == (i_bits == '0));
    end
  end
`endif

endmodule
