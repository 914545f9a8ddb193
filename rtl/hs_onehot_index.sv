// Index of the set bit of a one-hot vector.
module hs_onehot_index #(
    parameter  int unsigned WIDTH   = 4,
    localparam int unsigned INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [  WIDTH-1:0] i_one_hot,
    output logic [INDEX_W-1:0] o_index
);

  // OR OF THE INDICES
  // Each index bit is the OR of the positions that have it, so a one-hot
  // input needs no priority logic.
  always_comb begin
    o_index = '0;
    for (int position = 0; position < WIDTH; position++) begin
      if (i_one_hot[position]) begin
        o_index = o_index | INDEX_W'(position);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Unknown bits are skipped, since a select whose result is not used may see them,
  // and so is the start, before any register that feeds the select is reset.
  always_comb begin
    if (!$isunknown(i_one_hot) && $time > 0) begin
      assert ($onehot0(i_one_hot));
    end
  end
`endif

endmodule
