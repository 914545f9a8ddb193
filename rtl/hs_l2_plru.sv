// Tree pseudo-LRU state of every set of the L2 4 KiB array.
module hs_l2_plru #(
  parameter  int unsigned SETS  = hs_pkg::L2_SETS,
  parameter  int unsigned WAYS  = hs_pkg::L2_WAYS,
  localparam int unsigned SET_W = $clog2(SETS),
  localparam int unsigned WAY_W = $clog2(WAYS),
  localparam int unsigned NODES = WAYS - 1
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_read,        // a set is read for the next cycle
  input  logic [SET_W-1:0] i_read_set,    // unless a lookup comes with its own set
  input  logic             i_lookup,
  input  logic [SET_W-1:0] i_lookup_set,
  input  logic [SET_W-1:0] i_set,         // read in the previous cycle
  output logic [WAY_W-1:0] o_victim,      // of i_set
  input  logic             i_touch,       // i_way of i_set was used
  input  logic [WAY_W-1:0] i_way
);

  // Node n has children 2n+1 (lower ways) and 2n+2 (upper ways). A node bit
  // points at the half that holds the next victim.
  logic [NODES-1:0] tree_r                                                    [SETS];
  logic [NODES-1:0] tree;
  logic [NODES-1:0] read_tree_r;
  logic [NODES-1:0] read_tree_nxt;
  logic             read_same_r;  // the set read last is the one touched then
  logic             touch_r;
  logic [SET_W-1:0] touch_set_r;
  logic [ SETS-1:0] touch_at_r;  // one-hot of touch_set_r
  logic [WAY_W-1:0] touch_way_r;
  logic [NODES-1:0] touch_tree_r;  // tree of the touched set before the touch
  logic [NODES-1:0] touched_tree;

  function automatic logic [NODES-1:0] point_away(logic [NODES-1:0] bits, logic [WAY_W-1:0] way);
    int unsigned node;
    logic        upper;
    node = 0;
    for (int level = 0; level < WAY_W; level++) begin
      upper      = way[WAY_W-1-level];
      bits[node] = !upper;
      node       = 2 * node + 1 + int'(upper);
    end
    return bits;
  endfunction

  // TOUCH
  // A touch is registered and written one cycle later, so that the late hit
  // and fill decisions only reach a few flops. Reads of the set in between
  // take the touched tree from the touch registers.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      touch_r <= 1'b0;
    end else begin
      touch_r <= i_touch;
    end
  end

  always_ff @(posedge i_clk) begin
    touch_set_r  <= i_set;
    touch_way_r  <= i_way;
    touch_tree_r <= tree;
    for (int set = 0; set < SETS; set++) begin
      touch_at_r[set] <= i_set == SET_W'(set);
    end
  end

  assign touched_tree = point_away(touch_tree_r, touch_way_r);

  // READ STAGE
  // The tree of a set is taken in the cycle its RAM word is read, so that the
  // victim and the update need no set mux. The lookup valid selects only
  // after the set mux, because it arrives late. A touch in the read cycle
  // itself is applied in the next cycle.
  always_comb begin
    logic [SET_W-1:0] set;
    set           = i_lookup ? i_lookup_set : i_read_set;
    read_tree_nxt = i_lookup ? tree_r[i_lookup_set] : tree_r[i_read_set];
    if (touch_r && (touch_set_r == set)) begin
      read_tree_nxt = touched_tree;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_read) begin
      read_tree_r <= read_tree_nxt;
      read_same_r <= i_lookup ? (i_lookup_set == i_set) : (i_read_set == i_set);
    end
  end

  assign tree = (touch_r && read_same_r) ? touched_tree : read_tree_r;

  always_comb begin
    int unsigned node;
    o_victim = '0;
    node     = 0;
    for (int level = 0; level < WAY_W; level++) begin
      o_victim = (o_victim << 1) | WAY_W'(tree[node]);
      node     = 2 * node + 1 + int'(tree[node]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int set = 0; set < SETS; set++) begin
        tree_r[set] <= '0;
      end
    end else begin
      for (int set = 0; set < SETS; set++) begin
        if (touch_r && touch_at_r[set]) tree_r[set] <= touched_tree;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_touch_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_touch |-> $past(
    i_read
  ) && ($past(
    i_lookup ? i_lookup_set : i_read_set
  ) == i_set))
  else $error("hs_l2_plru: touch of a set that was not read in the previous cycle");

  initial begin
    assert ((WAYS >= 2) && ((WAYS & (WAYS - 1)) == 0))
    else $fatal(1, "hs_l2_plru: WAYS must be a power of two");
  end
`endif

endmodule
