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

  localparam int unsigned GROUP = 4;
  localparam int unsigned GROUPS = (WIDTH + GROUP - 1) / GROUP;

  // GROUPED SEARCH
  // The grant is the lowest requester above the pointer, else the lowest
  // requester, else the fallback as it is. The three are searched as one list in two
  // fixed levels, the bits below within a group of four and the groups below,
  // and the same prefix gives the grant and the requesters above it. Only
  // group signals fan out to whole groups, so no signal of the search drives
  // every bit, and synthesis cannot chain the levels into one long ripple.
  typedef struct packed {
    logic [WIDTH-1:0] grant;
    logic [WIDTH-1:0] above;  // the bits after the grant
  } search_t;

  typedef logic [GROUPS-1:0][GROUP-1:0] grouped_t;

  function automatic logic [GROUPS-1:0] groups_below(logic [GROUPS-1:0] group_any);
    logic [GROUPS-1:0] below;
    below = '0;
    for (int group = 1; group < GROUPS; group++) begin
      below[group] = group_any[group-1];
    end
    for (int shift = 1; shift < GROUPS; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return below;
  endfunction

  function automatic search_t search(logic [WIDTH-1:0] masked, logic [WIDTH-1:0] request,
                                     logic [WIDTH-1:0] fallback);
    grouped_t [2:0] bits;  // [tier] masked, request, fallback
    grouped_t [2:0] in_group;  // bits below within the group
    logic [2:0][GROUPS-1:0] group_any;
    logic [2:0][GROUPS-1:0] group_below;
    logic [1:0] tier_any;  // the fallback tier needs none
    logic [2:0][GROUPS-1:0] wins;  // the group holds the grant of that tier
    logic [GROUPS-1:0] above_group;
    grouped_t grant;
    grouped_t above;
    search_t result;
    bits = '0;
    for (int index = 0; index < WIDTH; index++) begin
      bits[0][index/GROUP][index%GROUP] = masked[index];
      bits[1][index/GROUP][index%GROUP] = request[index];
      bits[2][index/GROUP][index%GROUP] = fallback[index];
    end

    // within the groups
    for (int tier = 0; tier < 3; tier++) begin
      for (int group = 0; group < GROUPS; group++) begin
        logic seen;
        seen = 1'b0;
        for (int bit_index = 0; bit_index < GROUP; bit_index++) begin
          in_group[tier][group][bit_index] = seen;
          seen = seen | bits[tier][group][bit_index];
        end
        group_any[tier][group] = seen;
      end
      group_below[tier] = groups_below(group_any[tier]);
    end
    tier_any[0] = |group_any[0];
    tier_any[1] = |group_any[1];

    // across the groups
    for (int group = 0; group < GROUPS; group++) begin
      wins[0][group] = group_any[0][group] && !group_below[0][group];
      wins[1][group] = !tier_any[0] && group_any[1][group] && !group_below[1][group];
      wins[2][group] = !tier_any[0] && !tier_any[1];
      above_group[group] = tier_any[0] ? group_below[0][group] :
          tier_any[1] ? group_below[1][group] : group_below[2][group];
    end

    // bits
    for (int group = 0; group < GROUPS; group++) begin
      for (int bit_index = 0; bit_index < GROUP; bit_index++) begin
        grant[group][bit_index] = wins[2][group] & bits[2][group][bit_index];
        above[group][bit_index] = above_group[group];
        for (int tier = 0; tier < 3; tier++) begin
          above[group][bit_index] = above[group][bit_index] |
              (wins[tier][group] & in_group[tier][group][bit_index]);
        end
        for (int tier = 0; tier < 2; tier++) begin
          grant[group][bit_index] = grant[group][bit_index] |
              (wins[tier][group] & bits[tier][group][bit_index] & !in_group[tier][group][bit_index]);
        end
      end
    end

    for (int index = 0; index < WIDTH; index++) begin
      result.grant[index] = grant[index/GROUP][index%GROUP];
      result.above[index] = above[index/GROUP][index%GROUP];
    end
    return result;
  endfunction

  logic [WIDTH-1:0] above_mask_r;  // requesters after the last grant

  // GRANT
  if (REGISTERED) begin : g_registered
    // The grant in use leaves the requests and moves the pointer before the
    // next grant is chosen, so the order is that of the combinational arbiter.
    // Both outcomes are prepared, which keeps the advance off the arbitration.
    // The requesters above each outcome are registered with it, so the move
    // starts from a register and not from a prefix of the grant.
    logic    [WIDTH-1:0] grant_r;
    logic    [WIDTH-1:0] grant_above_r;  // requesters after grant_r
    search_t [      1:0] next;  // [move]
    logic                move;

    assign move    = i_advance && (|grant_r);
    assign next[0] = search(i_request & above_mask_r, i_request, i_fallback);
    assign next[1] = search(i_request & grant_above_r, i_request & ~grant_r, i_fallback);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        above_mask_r  <= '0;
        grant_r       <= '0;
        grant_above_r <= '0;
      end else begin
        if (move) begin
          above_mask_r <= grant_above_r;
        end
        grant_r       <= next[move].grant;
        grant_above_r <= next[move].above;
      end
    end

    assign o_grant = grant_r;
  end else begin : g_direct
    search_t next;

    assign next = search(i_request & above_mask_r, i_request, i_fallback);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        above_mask_r <= '0;
      end else if (i_advance && (|next.grant)) begin
        above_mask_r <= next.above;
      end
    end

    assign o_grant = next.grant;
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
