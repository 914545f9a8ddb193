// G-stage TLB of leaf and non-leaf G-stage PTEs for the walkers' guest physical reads.
module hs_gtlb
  import hs_pkg::*;
  import hs_walk_pkg::*;
#(
    parameter  int unsigned ENTRIES = 128,
    localparam int unsigned INDEX_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // LOOKUP
    input  gtlb_key_t            i_lookup_key,  // compared one cycle before the hit
    output logic                 o_hit,
    output level_e               o_hit_level,
    input  logic                 i_read,        // take the hit
    output logic      [XLEN-1:0] o_read_pte,    // two cycles after i_read

    // FILL
    input logic                 i_fill,
    input gtlb_key_t            i_fill_key,
    input level_e               i_fill_level,
    input logic                 i_fill_leaf,
    input logic      [XLEN-1:0] i_fill_pte,

    // INVALIDATION
    // HFENCE.GVMA names no ASID, so those fields are not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic   i_inv_valid,
    input fence_t i_fence
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned LEVELS = 4;

  // ENTRIES
  logic      [ENTRIES-1:0]              valid_r;
  logic      [ENTRIES-1:0]              leaf_r;
  level_e    [ENTRIES-1:0]              level_r;
  gtlb_key_t [ENTRIES-1:0]              key_r;

  // COMPARE
  // The tags are compared in the cycle before the hit is used, and the
  // result is registered by kind of entry. An entry filled or invalidated in
  // the compare cycle drops out.
  logic      [ENTRIES-1:0]              fill_here;
  logic      [ENTRIES-1:0]              inv_clear;
  logic      [ENTRIES-1:0]              match;
  logic      [ LEVELS-1:0][ENTRIES-1:0] leaf_match;
  logic      [ LEVELS-1:1][ENTRIES-1:0] pointer_match;  // no pointer at the last level
  logic      [ LEVELS-1:0][ENTRIES-1:0] leaf_match_r;
  logic      [ LEVELS-1:1][ENTRIES-1:0] pointer_match_r;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_match
    assign match[entry] = valid_r[entry] && (key_r[entry].vmid == i_lookup_key.vmid)
                       && ~|((key_r[entry].gpn ^ i_lookup_key.gpn) & level_vpn_mask(
        level_r[entry]
    ));
    for (genvar level = 0; level < LEVELS; level++) begin : g_level
      assign leaf_match[level][entry] = match[entry] && leaf_r[entry]
                                     && (level_r[entry] == level_e'(level));
      if (level > 0) begin : g_pointer
        assign pointer_match[level][entry] = match[entry] && !leaf_r[entry]
                                          && (level_r[entry] == level_e'(level));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int level = 0; level < LEVELS; level++) begin
      leaf_match_r[level] <= leaf_match[level] & ~fill_here & ~inv_clear;
      if (level > 0) begin
        pointer_match_r[level] <= pointer_match[level] & ~fill_here & ~inv_clear;
      end
    end
  end

  // HIT
  // A leaf wins, else the deepest pointer, so a walk resumes one level
  // above the leaf. Leaves are taken smallest first, so that the hit level
  // comes from the match vectors and not from the entry picked.
  logic [ LEVELS-1:0][INDEX_W-1:0] leaf_index;
  logic [ LEVELS-1:0]              leaf_any;
  logic [ LEVELS-1:1][INDEX_W-1:0] pointer_index;
  logic [ LEVELS-1:1]              pointer_any;
  logic [INDEX_W-1:0]              hit_index;

  for (genvar level = 0; level < LEVELS; level++) begin : g_index
    hs_first_index #(
        .WIDTH(ENTRIES)
    ) u_leaf (
        .i_bits (leaf_match_r[level]),
        .o_index(leaf_index[level]),
        .o_any  (leaf_any[level])
    );
    if (level > 0) begin : g_pointer
      hs_first_index #(
          .WIDTH(ENTRIES)
      ) u_pointer (
          .i_bits (pointer_match_r[level]),
          .o_index(pointer_index[level]),
          .o_any  (pointer_any[level])
      );
    end
  end

  always_comb begin
    o_hit       = 1'b0;
    o_hit_level = LEVEL_4K;
    hit_index   = leaf_index[LEVEL_4K];
    for (int level = LEVELS - 1; level > 0; level--) begin
      if (pointer_any[level]) begin
        o_hit       = 1'b1;
        o_hit_level = level_e'(level);
        hit_index   = pointer_index[level];
      end
    end
    for (int level = LEVELS - 1; level >= 0; level--) begin
      if (leaf_any[level]) begin
        o_hit       = 1'b1;
        o_hit_level = level_e'(level);
        hit_index   = leaf_index[level];
      end
    end
  end

  // INVALIDATION
  // HFENCE.GVMA removes the entries of its VMID that cover its address, or
  // every entry of the VMID without one. Other fences leave the G stage alone.
  // A fill in the broadcast cycle is judged by the same rule and is not
  // kept when the broadcast covers it.
  logic [VPN_W-1:0] inv_gpn;
  logic [VPN_W-1:0] fill_mask;
  logic             fill_vmid_match;
  logic             fill_addr_match;
  logic             fill_covered;

  assign inv_gpn = i_fence.addr[PAGE_OFFSET_W+:VPN_W];
  assign fill_mask = level_vpn_mask(i_fill_level);
  assign fill_vmid_match = !i_fence.has_vmid || (i_fence.vmid == i_fill_key.vmid);
  assign fill_addr_match = !i_fence.has_addr || ~|((i_fill_key.gpn ^ inv_gpn) & fill_mask);
  assign fill_covered = i_inv_valid && (i_fence.kind == FENCE_HFENCE_GVMA)
                     && fill_vmid_match && fill_addr_match;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_inv
    logic vmid_match;
    logic addr_match;

    assign vmid_match = !i_fence.has_vmid || (i_fence.vmid == key_r[entry].vmid);
    assign addr_match = !i_fence.has_addr || ~|((key_r[entry].gpn ^ inv_gpn) & level_vpn_mask(
        level_r[entry]
    ));
    assign inv_clear[entry] = i_inv_valid && (i_fence.kind == FENCE_HFENCE_GVMA)
                           && vmid_match && addr_match;
  end

  // FILL
  // The tag is valid from the cycle after the fill and the RAM word is written
  // in that cycle, so the earliest read of it, one cycle later, finds it.
  // A free entry goes first, else the pseudo-LRU victim. The victim is chosen
  // a cycle ahead and registered, decoded as well, which keeps the choice
  // off the fill path. Free entries are taken from the registers alone, so
  // an entry freed by an invalidation counts as free one cycle later, and a
  // fill in that cycle can take a valid entry while a freed one waits.
  logic [ENTRIES-1:0] valid_kept;  // next valid entries without a fill
  logic [ENTRIES-1:0] valid_taken;  // and with one
  logic [ENTRIES-1:0] free_kept;  // free entries without a fill
  logic [INDEX_W-1:0] lru_kept;
  logic [INDEX_W-1:0] lru_taken;
  logic [ENTRIES-1:0] lru_line_kept;
  logic [ENTRIES-1:0] lru_line_taken;
  logic [INDEX_W-1:0] victim_r;
  logic [ENTRIES-1:0] victim_line_r;  // victim_r decoded
  logic [INDEX_W-1:0] victim_nxt;
  logic [ENTRIES-1:0] victim_line_nxt;

  assign fill_here = victim_line_r & {ENTRIES{i_fill}};

  always_comb begin
    valid_kept  = valid_r & ~inv_clear;
    valid_taken = (valid_kept & ~victim_line_r) | (victim_line_r & {ENTRIES{!fill_covered}});
    free_kept   = ~valid_r;
  end

  // The next victim is found for both outcomes of the fill, which then only
  // selects one.
  hs_victim_choice #(
      .ENTRIES(ENTRIES)
  ) u_victim (
      .i_free          (free_kept),
      .i_victim_line   (victim_line_r),
      .i_take          (i_fill),
      .i_lru_kept      (lru_kept),
      .i_lru_taken     (lru_taken),
      .i_lru_line_kept (lru_line_kept),
      .i_lru_line_taken(lru_line_taken),
      .o_victim        (victim_nxt),
      .o_victim_line   (victim_line_nxt)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r       <= '0;
      victim_r      <= '0;
      victim_line_r <= ENTRIES'(1);
    end else begin
      valid_r       <= i_fill ? valid_taken : valid_kept;
      victim_r      <= victim_nxt;
      victim_line_r <= victim_line_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (fill_here[entry]) begin
        key_r[entry]   <= i_fill_key;
        level_r[entry] <= i_fill_level;
        leaf_r[entry]  <= i_fill_leaf;
      end
    end
  end

  // The hit is touched in the cycle after it is taken, from the RAM address
  // register.
  logic               read_valid_r;
  logic [INDEX_W-1:0] read_index_r;

  hs_pwc_plru #(
      .ENTRIES(ENTRIES)
  ) u_plru (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .o_victim_taken     (lru_taken),
      .o_victim_kept      (lru_kept),
      .o_victim_line_taken(lru_line_taken),
      .o_victim_line_kept (lru_line_kept),
      .i_hit_touch        (read_valid_r),
      .i_hit_index        (read_index_r),
      .i_alloc_touch      (i_fill),
      .i_alloc_index      (victim_r)
  );

  // DATA
  logic               write_valid_r;
  logic [INDEX_W-1:0] write_index_r;
  logic [   XLEN-1:0] write_pte_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r  <= 1'b0;
      write_valid_r <= 1'b0;
    end else begin
      read_valid_r  <= i_read;
      write_valid_r <= i_fill;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_read) begin
      read_index_r <= hit_index;
    end
    if (i_fill) begin
      write_index_r <= victim_r;
      write_pte_r   <= i_fill_pte;
    end
  end

  hs_ram_1p #(
      .DEPTH(ENTRIES),
      .WIDTH(XLEN)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (i_rst_n && (read_valid_r || write_valid_r)),
      .i_we   (write_valid_r),
      .i_addr (write_valid_r ? write_index_r : read_index_r),
      .i_wdata(write_pte_r),
      .o_rdata(o_read_pte)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read |-> o_hit)
  else $error("G-stage TLB read without a hit");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    victim_line_r == (ENTRIES'(1) << victim_r))
  else $error("decoded victim differs from the victim");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_read && i_fill))
  else $error("G-stage TLB read and fill in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill |-> (i_fill_leaf || (i_fill_level != LEVEL_4K)))
  else $error("G-stage pointer at the last level filled");
`endif

endmodule
