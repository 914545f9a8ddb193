// Fully associative superpage array of one L2 bank.
module hs_l2_superpages
  import hs_pkg::entry_tag_t, hs_pkg::xlate_t, hs_pkg::fence_t, hs_pkg::level_e, hs_pkg::LEVEL_4K;
#(
  parameter  int unsigned SUPERPAGES = hs_pkg::L2_SUPERPAGES,
  localparam int unsigned INDEX_W    = (SUPERPAGES > 1) ? $clog2(SUPERPAGES) : 1
) (
  input logic i_clk,
  input logic i_rst_n,

  // COMPARE STAGE
  // A lookup key, or the tag of a fill that writes in the next cycle.
  input  entry_tag_t i_key,
  input  entry_tag_t i_compare_fill_key,
  input  level_e     i_compare_fill_level,
  input  logic       i_compare,
  output logic       o_hit,                 // the lookup of the previous cycle
  output xlate_t     o_hit_xlate,

  // FILL
  input logic       i_fill,       // write this cycle, compared in the previous one
  input entry_tag_t i_fill_key,
  input xlate_t     i_fill_xlate,

  // INVALIDATION
  input logic   i_inv_start,       // broadcast of i_inv_new_fence in this cycle
  input fence_t i_inv_new_fence,
  input logic   i_inv_active,
  input logic   i_inv_active_next
);

  entry_tag_t                  tags_r    [SUPERPAGES];
  xlate_t                      xlates_r  [SUPERPAGES];
  logic       [SUPERPAGES-1:0] valid_r;
  logic       [SUPERPAGES-1:0] valid_nxt;
  localparam logic [SUPERPAGES-1:0] LOWEST_ENTRY = {{(SUPERPAGES - 1) {1'b0}}, 1'b1};

  logic [SUPERPAGES-1:0] match;
  logic [SUPERPAGES-1:0] fill_match;
  logic [SUPERPAGES-1:0] covered_nxt;
  logic [SUPERPAGES-1:0] covered_r;
  logic [SUPERPAGES-1:0] covered_next;
  logic [SUPERPAGES-1:0] live_r;
  logic [SUPERPAGES-1:0] live_nxt;
  logic [SUPERPAGES-1:0] same_tag_r;
  logic [SUPERPAGES-1:0] empty_choice_r;  // lowest empty entry, else the victim
  logic                  free_any_r;
  logic [SUPERPAGES-1:0] live;
  logic [SUPERPAGES-1:0] same_tag;
  logic [SUPERPAGES-1:0] same_level;
  logic [SUPERPAGES-1:0] free;
  logic [SUPERPAGES-1:0] match_r;
  logic [SUPERPAGES-1:0] hit_live;
  logic [SUPERPAGES-1:0] write_sel;
  logic [   INDEX_W-1:0] victim_r;
  logic [   INDEX_W-1:0] victim_nxt;
  logic [SUPERPAGES-1:0] hit_first;
  logic [SUPERPAGES-1:0] same_first;
  logic [SUPERPAGES-1:0] free_first;
  logic [SUPERPAGES-1:0] victim_sel;
  logic [SUPERPAGES-1:0] write_first;
  logic                  same_any;
  logic                  free_any;
  logic                  use_victim;

  // COMPARE
  for (genvar entry = 0; entry < SUPERPAGES; entry++) begin : g_entry
    hs_l2_entry_match u_match (
      .i_key   (i_key),
      .i_tag   (tags_r[entry]),
      .i_level (xlates_r[entry].level),
      .i_global(xlates_r[entry].is_global),
      .o_match (match[entry])
    );

    hs_l2_entry_match u_fill_match (
      .i_key   (i_compare_fill_key),
      .i_tag   (tags_r[entry]),
      .i_level (xlates_r[entry].level),
      .i_global(xlates_r[entry].is_global),
      .o_match (fill_match[entry])
    );

    hs_fence_cover u_fence_match (
      .i_fence        (i_inv_new_fence),
      .i_vpn          (tags_r[entry].vpn),
      .i_v            (tags_r[entry].v),
      .i_asid         (tags_r[entry].asid),
      .i_vmid         (tags_r[entry].vmid),
      .i_level        (xlates_r[entry].level),
      .i_guest_level  (xlates_r[entry].guest_level),
      .i_vs_bare      (tags_r[entry].vs_bare),
      .i_global       (xlates_r[entry].is_global),
      .i_fault        (1'b0),
      .i_fault_level  (LEVEL_4K),
      .i_fault_s1_leaf(1'b0),
      .o_covered      (covered_nxt[entry])
    );
  end

  // COVERAGE
  // Coverage is registered in the broadcast cycle and then held, to keep the
  // fence compare off the hit and replacement paths. An entry written later
  // is never covered by the fence being cleaned up, because the bank writes
  // no fill that it covers nor in a broadcast cycle.
  assign covered_next = i_inv_start ? covered_nxt : (covered_r & ~write_sel);

  always_ff @(posedge i_clk) begin
    covered_r <= covered_next;
  end

  // Entries covered by the invalidation being cleaned up count as empty, for
  // hits and for replacement alike. The live entries are kept in a register
  // of their own, to keep the cleanup state off the replacement choice.
  assign live_nxt = valid_nxt & ~({SUPERPAGES{i_inv_active_next}} & covered_next);
  assign live = live_r;

  always_comb begin
    for (int entry = 0; entry < SUPERPAGES; entry++) begin
      same_level[entry] = (xlates_r[entry].level == i_compare_fill_level);
    end
  end

  // COMPARE STAGE
  // The match vector is taken in every cycle and qualified again in the next
  // one, so that an entry cleared in between never answers or is replaced as
  // the same tag. Only the write of the compared fill can change an entry in
  // between, because a fill takes two slots. It is not gated by i_compare,
  // whose valid arrives late, because the bank uses it only after a compare.
  // A fill key has its own compare, which only chooses the entry it writes.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      match_r <= '0;
    end else begin
      match_r <= match & live;
    end
  end

  assign hit_live = match_r & live;

  hs_first_one #(
    .WIDTH(SUPERPAGES)
  ) u_hit_first (
    .i_bits (hit_live),
    .o_first(hit_first),
    .o_any  (o_hit)
  );

  always_comb begin
    o_hit_xlate = '0;
    for (int entry = 0; entry < SUPERPAGES; entry++) begin
      o_hit_xlate = o_hit_xlate | (xlates_r[entry] & {$bits(xlate_t) {hit_first[entry]}});
    end
  end

  // REPLACEMENT
  // Same tag first, then the lowest empty entry, then the rotating victim.
  // The same-tag entries and the lowest empty entry are taken in the compare
  // cycle of the fill, and the write cycle picks among them. A broadcast in
  // the compare cycle is left out of the choice, to keep the fence compare
  // off it. It can only turn live entries into empty ones, so the choice
  // never makes a second entry of one tag and never evicts a live entry
  // while an empty one was known.
  assign free = ~live_r;

  always_ff @(posedge i_clk) begin
    same_tag_r     <= fill_match & live_r & same_level;
    empty_choice_r <= free_any ? free_first : victim_sel;
    free_any_r     <= free_any;
  end

  assign same_tag = same_tag_r;

  hs_first_one #(
    .WIDTH(SUPERPAGES)
  ) u_same_first (
    .i_bits (same_tag),
    .o_first(same_first),
    .o_any  (same_any)
  );

  hs_first_one #(
    .WIDTH(SUPERPAGES)
  ) u_free_first (
    .i_bits (free),
    .o_first(free_first),
    .o_any  (free_any)
  );

  assign victim_sel  = LOWEST_ENTRY << victim_r;
  assign use_victim  = !same_any && !free_any_r;
  assign write_first = same_any ? same_first : empty_choice_r;

  always_comb begin
    victim_nxt = victim_r;
    if (i_fill && use_victim) begin
      victim_nxt = (victim_r == INDEX_W'(SUPERPAGES - 1)) ? '0 : victim_r + 1'b1;
    end
  end

  always_comb begin
    write_sel = '0;
    if (i_fill) begin
      write_sel = write_first;
    end
  end

  // STATE
  always_comb begin
    valid_nxt = valid_r;
    if (i_inv_active) begin
      valid_nxt = valid_nxt & ~covered_r;
    end
    valid_nxt = valid_nxt | write_sel;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      live_r   <= '0;
      victim_r <= '0;
    end else begin
      valid_r  <= valid_nxt;
      live_r   <= live_nxt;
      victim_r <= victim_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < SUPERPAGES; entry++) begin
      if (write_sel[entry]) begin
        tags_r[entry]   <= i_fill_key;
        xlates_r[entry] <= i_fill_xlate;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    live_r == (valid_r & ~({SUPERPAGES{i_inv_active}} & covered_r)))
  else $error("hs_l2_superpages: live register differs from the valid and covered bits");

  // The write choice as taken in the write cycle itself.
  logic [SUPERPAGES-1:0] fill_match_r;
  logic [SUPERPAGES-1:0] check_same;
  logic [SUPERPAGES-1:0] check_free;
  logic [SUPERPAGES-1:0] check_first;

  always_ff @(posedge i_clk) begin
    fill_match_r <= fill_match & live;
  end

  always_comb begin
    check_first = '0;
    for (int entry = 0; entry < SUPERPAGES; entry++) begin
      check_same[entry] = fill_match_r[entry] && live[entry]
          && (xlates_r[entry].level == i_fill_xlate.level);
      check_free[entry] = !live[entry];
    end
    for (int entry = SUPERPAGES - 1; entry >= 0; entry--) begin
      if (check_same[entry]) begin
        check_first = LOWEST_ENTRY << entry;
      end
    end
    if (check_same == '0) begin
      check_first = LOWEST_ENTRY << victim_r;
      for (int entry = SUPERPAGES - 1; entry >= 0; entry--) begin
        if (check_free[entry]) begin
          check_first = LOWEST_ENTRY << entry;
        end
      end
    end
  end

  a_write_choice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill && !$past(
    i_inv_start
  ) |-> (write_first == check_first))
  else $error("hs_l2_superpages: entry chosen in the compare cycle differs from the write cycle");

  a_write_no_live_other :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill |-> ((write_first & live & ~check_same) == '0) || use_victim)
  else $error("hs_l2_superpages: live entry of another tag replaced while one was empty");

  a_fill_not_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill |-> (i_fill_xlate.level != LEVEL_4K))
  else $error("hs_l2_superpages: 4 KiB fill");

  a_no_fill_in_broadcast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_inv_start && i_fill))
  else $error("hs_l2_superpages: fill in a broadcast cycle");

  a_compare_not_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_compare && i_fill))
  else $error("hs_l2_superpages: compare and fill in one cycle");

  a_fill_compared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill |-> $past(
    i_compare
  ) && ($past(
    i_compare_fill_key
  ) == i_fill_key))
  else $error("hs_l2_superpages: fill without its compare");
`endif

endmodule
