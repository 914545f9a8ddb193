// Tree pseudo-LRU over the entries of a walk cache, with two uses per cycle.
module hs_pwc_plru #(
    parameter  int unsigned ENTRIES = 64,
    localparam int unsigned INDEX_W = $clog2(ENTRIES),
    localparam int unsigned NODES   = ENTRIES - 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    output logic [INDEX_W-1:0] o_victim,
    input  logic               i_first_touch,   // applied first
    input  logic [INDEX_W-1:0] i_first_index,
    input  logic               i_second_touch,
    input  logic [INDEX_W-1:0] i_second_index
);

  // Node n has children 2n+1 (lower entries) and 2n+2 (upper entries). A node
  // bit points at the half that holds the next victim.
  logic [NODES-1:0] tree_r;
  logic [NODES-1:0] tree_first;
  logic [NODES-1:0] tree_nxt;

  function automatic logic [NODES-1:0] touch(logic [NODES-1:0] tree, logic [INDEX_W-1:0] index);
    logic        [NODES-1:0] result;
    int unsigned             node;
    logic                    upper;
    result = tree;
    node   = 0;
    for (int level = 0; level < INDEX_W; level++) begin
      upper        = index[INDEX_W-1-level];
      result[node] = !upper;
      node         = 2 * node + 1 + int'(upper);
    end
    return result;
  endfunction

  always_comb begin
    int unsigned node;
    o_victim = '0;
    node     = 0;
    for (int level = 0; level < INDEX_W; level++) begin
      o_victim = (o_victim << 1) | INDEX_W'(tree_r[node]);
      node     = 2 * node + 1 + int'(tree_r[node]);
    end
  end

  assign tree_first = i_first_touch ? touch(tree_r, i_first_index) : tree_r;
  assign tree_nxt   = i_second_touch ? touch(tree_first, i_second_index) : tree_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tree_r <= '0;
    end else begin
      tree_r <= tree_nxt;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert ((ENTRIES >= 2) && ((ENTRIES & (ENTRIES - 1)) == 0))
    else $fatal(1, "hs_pwc_plru: %0d entries is not a power of two", ENTRIES);
  end
`endif

endmodule
