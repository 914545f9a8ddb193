// Tree pseudo-LRU over the entries of a walk cache, with two uses per cycle.
module hs_pwc_plru #(
    parameter  int unsigned ENTRIES = 64,
    localparam int unsigned INDEX_W = $clog2(ENTRIES),
    localparam int unsigned NODES   = ENTRIES - 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    output logic [INDEX_W-1:0] o_victim_touched,  // next victim when the first touch is taken
    output logic [INDEX_W-1:0] o_victim_idle,     // and when it is not
    input  logic               i_first_touch,     // applied first
    input  logic [INDEX_W-1:0] i_first_index,
    input  logic               i_second_touch,
    input  logic [INDEX_W-1:0] i_second_index
);

  // Node n has children 2n+1 (lower entries) and 2n+2 (upper entries). A node
  // bit points at the half that holds the next victim.
  logic [NODES-1:0] tree_r;
  logic [NODES-1:0] tree_nxt;
  logic [NODES-1:0] tree_touched;
  logic [NODES-1:0] tree_idle;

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

  // Exactly one entry has every node on its path pointing at it. Each entry
  // checks its own path, so the depth grows with the log of the size rather
  // than with a walk down the tree.
  function automatic logic [INDEX_W-1:0] victim(logic [NODES-1:0] tree);
    logic        [INDEX_W-1:0] index;
    logic        [INDEX_W-1:0] path;
    logic                      pointed;
    int unsigned               node;
    index = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      path    = INDEX_W'(entry);
      pointed = 1'b1;
      node    = 0;
      for (int level = 0; level < INDEX_W; level++) begin
        pointed = pointed && (tree[node] == path[INDEX_W-1-level]);
        node    = 2 * node + 1 + int'(path[INDEX_W-1-level]);
      end
      if (pointed) begin
        index = index | path;
      end
    end
    return index;
  endfunction

  // The next victim is walked for both outcomes of the first touch, so that
  // a late first touch only selects between them.
  always_comb begin
    tree_touched = touch(tree_r, i_first_index);
    tree_idle    = tree_r;
    if (i_second_touch) begin
      tree_touched = touch(tree_touched, i_second_index);
      tree_idle    = touch(tree_idle, i_second_index);
    end
  end

  assign tree_nxt         = i_first_touch ? tree_touched : tree_idle;
  assign o_victim_touched = victim(tree_touched);
  assign o_victim_idle    = victim(tree_idle);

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
