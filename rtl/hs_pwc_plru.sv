// Tree pseudo-LRU over the entries of a walk cache, with a hit and an allocation per cycle.
module hs_pwc_plru #(
    parameter  int unsigned ENTRIES = 64,
    localparam int unsigned INDEX_W = $clog2(ENTRIES),
    localparam int unsigned NODES   = ENTRIES - 1,
    localparam int unsigned HALF    = ENTRIES / 2
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    output logic [INDEX_W-1:0] o_victim_taken,       // next victim when the allocation is taken
    output logic [INDEX_W-1:0] o_victim_kept,        // and when it is not
    output logic [ENTRIES-1:0] o_victim_line_taken,  // the same decoded
    output logic [ENTRIES-1:0] o_victim_line_kept,
    input  logic               i_hit_touch,          // applied first
    input  logic [INDEX_W-1:0] i_hit_index,
    input  logic               i_alloc_touch,        // applied last
    input  logic [INDEX_W-1:0] i_alloc_index
);

  // Node n has children 2n+1 (lower entries) and 2n+2 (upper entries). A node
  // bit points at the half that holds the next victim.
  logic [NODES-1:0] tree_r;
  logic [NODES-1:0] tree_hit;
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

  // Each entry checks the nodes on its own path below the root, which gives
  // the victim of each half as a one-hot vector in the log of the size.
  function automatic logic [ENTRIES-1:0] half_victims(logic [NODES-1:0] tree);
    logic        [ENTRIES-1:0] pointed;
    logic        [INDEX_W-1:0] path;
    int unsigned               node;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      path           = INDEX_W'(entry);
      pointed[entry] = 1'b1;
      node           = 1 + int'(path[INDEX_W-1]);
      for (int level = 1; level < INDEX_W; level++) begin
        pointed[entry] = pointed[entry] && (tree[node] == path[INDEX_W-1-level]);
        node           = 2 * node + 1 + int'(path[INDEX_W-1-level]);
      end
    end
    return pointed;
  endfunction

  // NEXT VICTIM
  // The victim is chosen from the registered tree, so a hit touched in the
  // cycle of a choice counts from the next choice on. The allocation touch
  // comes last and points the root away from its own half, where no node is
  // on its path. The victim after it is therefore the victim of the other
  // half, and the late allocation index only selects a half.
  logic [ENTRIES-1:0] halves;
  logic [ENTRIES-1:0] lower_line;
  logic [ENTRIES-1:0] upper_line;
  logic [INDEX_W-2:0] lower_index;
  logic [INDEX_W-2:0] upper_index;

  assign halves     = half_victims(tree_r);
  assign lower_line = {{HALF{1'b0}}, halves[HALF-1:0]};
  assign upper_line = {halves[ENTRIES-1:HALF], {HALF{1'b0}}};

  hs_onehot_index #(
      .WIDTH(HALF)
  ) u_lower_index (
      .i_one_hot(halves[HALF-1:0]),
      .o_index  (lower_index)
  );

  hs_onehot_index #(
      .WIDTH(HALF)
  ) u_upper_index (
      .i_one_hot(halves[ENTRIES-1:HALF]),
      .o_index  (upper_index)
  );

  assign o_victim_kept       = tree_r[0] ? {1'b1, upper_index} : {1'b0, lower_index};
  assign o_victim_line_kept  = tree_r[0] ? upper_line : lower_line;
  assign o_victim_taken      = i_alloc_index[INDEX_W-1] ? {1'b0, lower_index} : {1'b1, upper_index};
  assign o_victim_line_taken = i_alloc_index[INDEX_W-1] ? lower_line : upper_line;

  // TREE UPDATE
  assign tree_hit            = i_hit_touch ? touch(tree_r, i_hit_index) : tree_r;
  assign tree_nxt            = i_alloc_touch ? touch(tree_hit, i_alloc_index) : tree_hit;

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
    assert ((ENTRIES >= 4) && ((ENTRIES & (ENTRIES - 1)) == 0))
    else $fatal(1, "hs_pwc_plru: %0d entries is not a power of two of at least four", ENTRIES);
  end

  // The victims of both outcomes against a walk down the tree.
  function automatic logic [INDEX_W-1:0] walk_down(logic [NODES-1:0] tree);
    logic        [INDEX_W-1:0] index;
    int unsigned               node;
    index = '0;
    node  = 0;
    for (int level = 0; level < INDEX_W; level++) begin
      index[INDEX_W-1-level] = tree[node];
      node                   = 2 * node + 1 + int'(tree[node]);
    end
    return index;
  endfunction

  logic [INDEX_W-1:0] expected_kept;
  logic [INDEX_W-1:0] expected_taken;

  assign expected_kept  = walk_down(tree_r);
  assign expected_taken = walk_down(touch(tree_r, i_alloc_index));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_victim_kept == expected_kept) && (o_victim_line_kept == (ENTRIES'(1) << expected_kept)))
  else $error("victim without the allocation differs from the tree");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_victim_taken == expected_taken) && (o_victim_line_taken == (ENTRIES'(1) << expected_taken)))
  else $error("victim after the allocation differs from the tree");
`endif

endmodule
