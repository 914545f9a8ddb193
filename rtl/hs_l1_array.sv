// Fully associative L1 entry array in flops, with lookup compare, install and invalidation clear.
module hs_l1_array
  import hs_pkg::*;
#(
    parameter  int unsigned ENTRIES    = L1D_ENTRIES,
    parameter  int unsigned PROBE_SPAN = 4,
    localparam int unsigned PROBES     = (ENTRIES + PROBE_SPAN - 1) / PROBE_SPAN,
    localparam int unsigned INDEX_W    = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // COMPARE PORT
    input  entry_tag_t [ PROBES-1:0] i_probe,     // one copy per PROBE_SPAN entries
    output logic       [ENTRIES-1:0] o_match,
    output logic       [ PROBES-1:0] o_span_used, // a span may hold a valid entry next cycle

    // INSTALL
    input logic       i_install_valid,
    input logic       i_install_drop,   // replace, but write nothing valid
    input entry_tag_t i_install_tag,
    input xlate_t     i_install_xlate,

    // INVALIDATION
    input logic i_inv_valid,  // arrival cycle of the broadcast
    input fence_t i_inv_fence,
    output logic   [ENTRIES-1:0] o_covered,    // entries the invalidation drops at the end of this cycle

    // ENTRY PERMISSIONS
    output perm_t [ENTRIES-1:0] o_s1_perm,
    output perm_t [ENTRIES-1:0] o_g_perm,

    // READ PORT
    input  logic   [ENTRIES-1:0] i_read_first,  // one-hot
    output xlate_t               o_read_xlate
);

  // ENTRY STATE
  logic       [ENTRIES-1:0] valid_r;
  logic       [ENTRIES-1:0] valid_nxt;
  entry_tag_t [ENTRIES-1:0] tag_r;
  xlate_t     [ENTRIES-1:0] xlate_r;
  logic       [INDEX_W-1:0] rotate_r;
  logic       [INDEX_W-1:0] rotate_nxt;

  logic       [ENTRIES-1:0] covered_r;  // cleared at the end of this cycle
  logic       [ENTRIES-1:0] covered_nxt;
  logic       [ENTRIES-1:0] replaced;
  logic                     free_any;
  logic       [INDEX_W-1:0] free_index;
  logic       [INDEX_W-1:0] victim;

  // COMPARE
  // Each span of entries reads its own copy of the probe.
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_compare
    entry_tag_t probe;
    logic       vpn_hit;
    logic       context_hit;

    assign probe = i_probe[entry/PROBE_SPAN];
    assign vpn_hit = ((tag_r[entry].vpn ^ probe.vpn) & level_vpn_mask(xlate_r[entry].level)) == '0;
    assign context_hit = (tag_r[entry].v == probe.v) && (tag_r[entry].vs_bare == probe.vs_bare) &&
                         (!probe.v || (tag_r[entry].vmid == probe.vmid)) &&
                         (xlate_r[entry].is_global || tag_r[entry].vs_bare ||
                          (tag_r[entry].asid == probe.asid));
    assign o_match[entry] = valid_r[entry] && vpn_hit && context_hit;
  end

  // INVALIDATION COVERAGE
  // The broadcast is compared in its arrival cycle and clears the entries in
  // the next one, where compares skip them and reads report them. The entry
  // written in the arrival cycle is compared apart, because its slot still
  // holds the entry it replaces.
  logic [ENTRIES-1:0] hit;
  logic               install_hit;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_cover

    hs_fence_cover u_cover (
        .i_fence        (i_inv_fence),
        .i_vpn          (tag_r[entry].vpn),
        .i_v            (tag_r[entry].v),
        .i_asid         (tag_r[entry].asid),
        .i_vmid         (tag_r[entry].vmid),
        .i_level        (xlate_r[entry].level),
        .i_guest_level  (xlate_r[entry].guest_level),
        .i_vs_bare      (tag_r[entry].vs_bare),
        .i_global       (xlate_r[entry].is_global),
        .i_fault        (1'b0),
        .i_fault_level  (LEVEL_4K),
        .i_fault_s1_leaf(1'b0),
        .o_covered      (hit[entry])
    );
  end

  hs_fence_cover u_install_cover (
      .i_fence        (i_inv_fence),
      .i_vpn          (i_install_tag.vpn),
      .i_v            (i_install_tag.v),
      .i_asid         (i_install_tag.asid),
      .i_vmid         (i_install_tag.vmid),
      .i_level        (i_install_xlate.level),
      .i_guest_level  (i_install_xlate.guest_level),
      .i_vs_bare      (i_install_tag.vs_bare),
      .i_global       (i_install_xlate.is_global),
      .i_fault        (1'b0),
      .i_fault_level  (LEVEL_4K),
      .i_fault_s1_leaf(1'b0),
      .o_covered      (install_hit)
  );

  always_comb begin
    covered_nxt = i_inv_valid ? hit : '0;
    if (i_inv_valid && i_install_valid) begin
      covered_nxt[victim] = install_hit;
    end
  end

  // VICTIM
  hs_first_index #(
      .WIDTH(ENTRIES)
  ) u_free (
      .i_bits (~valid_r),
      .o_index(free_index),
      .o_any  (free_any)
  );

  // An install overwrites nothing in place: it drops every matching entry of
  // its own size and writes a free entry, or the rotating victim when full.
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      replaced[entry] = i_install_valid && o_match[entry] &&
                        (xlate_r[entry].level == i_install_xlate.level);
    end

    victim     = free_any ? free_index : rotate_r;
    rotate_nxt = rotate_r;
    if (i_install_valid && !free_any) begin
      rotate_nxt = (rotate_r == INDEX_W'(ENTRIES - 1)) ? '0 : rotate_r + 1'b1;
    end
  end

  assign o_covered = covered_r;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      o_s1_perm[entry] = xlate_r[entry].s1_perm;
      o_g_perm[entry]  = xlate_r[entry].g_perm;
    end
  end

  // A dropped install still takes its victim, because the tag and result
  // are written there. With the array full the victim holds a valid entry,
  // whose valid bit must be cleared with it.
  always_comb begin
    valid_nxt = valid_r & ~(covered_r | replaced);
    if (i_install_valid) begin
      valid_nxt[victim] = !i_install_drop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      rotate_r  <= '0;
      covered_r <= '0;
    end else begin
      valid_r   <= valid_nxt;
      rotate_r  <= rotate_nxt;
      covered_r <= covered_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_install_valid) begin
      tag_r[victim]   <= i_install_tag;
      xlate_r[victim] <= i_install_xlate;
    end
  end

  // READ
  always_comb begin
    o_read_xlate = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (i_read_first[entry]) begin
        o_read_xlate = o_read_xlate | xlate_r[entry];
      end
    end
  end

  // SPAN OCCUPANCY
  // Entries only become valid by an install, so a span can hold a valid entry
  // in the next cycle only if it holds one now or takes this cycle's install.
  localparam int unsigned PADDED = PROBES * PROBE_SPAN;

  logic [PADDED-1:0] valid_padded;
  logic [PADDED-1:0] victim_padded;
  logic [PADDED-1:0] used_padded;

  always_comb begin
    valid_padded              = '0;
    valid_padded[ENTRIES-1:0] = valid_r;
    victim_padded             = '0;
    victim_padded[victim]     = i_install_valid;
    used_padded               = valid_padded | victim_padded;
  end

  for (genvar span = 0; span < PROBES; span++) begin : g_span
    assign o_span_used[span] = |used_padded[span*PROBE_SPAN+:PROBE_SPAN];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_victim_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_install_valid |-> (32'(victim) < ENTRIES));
  a_read_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_read_first));
  a_read_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_read_first & ~valid_r) == '0);
  a_drop_clears_victim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_install_valid && i_install_drop |=> !valid_r[$past(
      victim
  )]);
  for (genvar span = 0; span < PROBES; span++) begin : g_span_check
    a_span_used :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_span_used[span] |=> (valid_padded[span*PROBE_SPAN+:PROBE_SPAN] == '0));
  end
`endif

endmodule
