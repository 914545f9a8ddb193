// Index of the lowest set bit of a vector, through a tree of two-way selects.
module hs_first_index #(
    parameter  int unsigned WIDTH   = 4,
    localparam int unsigned INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1,
    localparam int unsigned PADDED  = 1 << INDEX_W
) (
    input  logic [  WIDTH-1:0] i_bits,
    output logic [INDEX_W-1:0] o_index,
    output logic               o_any
);

  // SELECT TREE
  // The input is padded to a power of two. Each level halves the nodes, and a
  // node keeps the lower half's index when the lower half has a bit set.
  logic [PADDED-1:0]              any;
  logic [PADDED-1:0][INDEX_W-1:0] index;

  always_comb begin
    any            = '0;
    any[WIDTH-1:0] = i_bits;
    index          = '0;
    for (int level = 0; level < INDEX_W; level++) begin
      for (int node = 0; node < (PADDED >> (level + 1)); node++) begin
        index[node]        = any[2*node] ? index[2*node] : index[2*node+1];
        index[node][level] = !any[2*node];
        any[node]          = any[2*node] || any[2*node+1];
      end
    end
  end

  assign o_index = index[0];
  assign o_any   = |i_bits;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Unknown bits are skipped, since a select whose result is not used may see them,
  // and so is the start, before any register that feeds the select is reset.
  always_comb begin
    if (o_any && !$isunknown(i_bits) && $time > 0) begin
      assert (i_bits[o_index]);
      for (int position = 0; position < WIDTH; position++) begin
        if (position < int'(o_index)) begin
          assert (!i_bits[position]);
        end
      end
    end
  end
`endif

endmodule
