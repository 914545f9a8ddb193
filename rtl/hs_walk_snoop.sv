// Invalidation snoop of one walk context.
module hs_walk_snoop
  import hs_pkg::*;
  import hs_walk_pkg::*;
(
    input  logic                i_inv_valid,
    input  fence_t              i_fence,
    input  logic                i_busy,
    input  logic                i_v,
    input  mode_e               i_s1_mode,
    input  logic   [ASID_W-1:0] i_asid,
    input  logic   [VMID_W-1:0] i_vmid,
    input  logic   [ VPN_W-1:0] i_vpn,
    input  phase_e              i_phase,
    input  level_e              i_s1_level,
    input  logic                i_s1_leaf,
    input  level_e              i_s1_leaf_level,
    input  logic                i_is_global,
    output logic                o_overtake,
    output logic                o_pend_any,       // compare again when the PTE is checked
    output logic                o_pend_asid,      // the same, for a fence that names the ASID
    output logic                o_pend_space      // ASID fence without address, decided at the leaf
);

  // REACHED PTE
  // Until its first-stage leaf is known the walk is compared as a fault at
  // the level it has reached, and afterwards as a translation of its leaf.
  // Only a first-stage read before the leaf can return the PTE that decides
  // a fault. The G-stage reads ahead of it are fenced by HFENCE.GVMA alone.
  logic holds_leaf;
  logic s1_read;

  assign holds_leaf = i_s1_leaf && (i_phase != PHASE_START);
  assign s1_read    = (i_phase == PHASE_S1);

  // COVERAGE
  // Only the VPN bits of the walk's mode are compared, so a fence address
  // that is not canonical still matches conservatively.
  logic   [VPN_W-1:0] mode_mask;
  fence_t             fence_in_mode;
  logic               covered;

  assign mode_mask = (i_s1_mode == MODE_SV48) ? VPN_W'((64'd1 << SV48_VPN_W) - 1)
                                              : VPN_W'((64'd1 << SV39_VPN_W) - 1);

  always_comb begin
    fence_in_mode = i_fence;
    fence_in_mode.addr[PAGE_OFFSET_W+:VPN_W] = i_fence.addr[PAGE_OFFSET_W+:VPN_W] & mode_mask;
  end

  hs_fence_cover u_cover (
      .i_fence        (fence_in_mode),
      .i_vpn          (i_vpn & mode_mask),
      .i_v            (i_v),
      .i_asid         (i_asid),
      .i_vmid         (i_vmid),
      .i_level        (i_s1_leaf_level),
      .i_guest_level  (i_s1_leaf_level),
      .i_global       (i_is_global),
      .i_fault        (!holds_leaf),
      .i_fault_level  (i_s1_level),
      .i_fault_s1_leaf(s1_read),
      .o_covered      (covered)
  );

  // DECISION
  logic active;
  logic first_stage_fence;
  logic s1_paged;

  assign active = i_inv_valid && i_busy;
  assign first_stage_fence = (i_fence.kind == FENCE_SFENCE_VMA)
                          || (i_fence.kind == FENCE_HFENCE_VVMA);
  assign s1_paged = (i_s1_mode != MODE_BARE);

  // HFENCE.GVMA overtakes every covered walk at once, because the walk's own
  // table reads depend on G-stage translations. A fence that names the ASID
  // covers no global translation, and a global pointer makes the whole walk
  // global. Before the leaf is read the walk cannot tell, so such a fence
  // without an address is only marked and the step that settles the walk
  // restarts it unless the leaf is global. An address fence over a
  // first-stage read in flight is marked too, and the step restarts the walk
  // only when it stops there, because an address fence covers leaf PTEs only.
  always_comb begin
    o_overtake   = 1'b0;
    o_pend_any   = 1'b0;
    o_pend_asid  = 1'b0;
    o_pend_space = 1'b0;
    if (active && !first_stage_fence) begin
      o_overtake = covered;
    end else if (active && s1_paged && holds_leaf) begin
      o_overtake = covered;
    end else if (active && s1_paged && !i_fence.has_addr) begin
      o_overtake   = covered && !i_fence.has_asid;
      o_pend_space = covered && i_fence.has_asid && !i_is_global;
    end else if (active && s1_paged && s1_read) begin
      o_pend_any  = covered && !i_fence.has_asid;
      o_pend_asid = covered && i_fence.has_asid;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown({i_inv_valid, i_busy})) begin
      assert (!(o_overtake && (o_pend_any || o_pend_asid || o_pend_space)))
      else $error("a snoop both overtakes and marks a fence pending");
      assert (!(o_pend_space && i_is_global))
      else $error("a global walk marked for an ASID fence");
    end
  end
`endif

endmodule
